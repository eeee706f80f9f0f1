=====================
Lunette-PRACH Results
=====================

Lunette-PRACH is measured at three levels. Cycle-level simulation of the RTL is
compared with a bit-accurate model and a floating-point model, the
floating-point model alone carries the studies of the covariance sources, the
restricted sets and the beam domain, and the RTL is synthesized and laid out
unit by unit in ASAP7 at 425 MHz. Every figure below names the make target that
measured it and, where it was recorded, the commit or RTL it was measured on.
The figures against the targets of the requirements are summarized in
``README.md``.

The release RTL is the RTL of commit ccad265, the cell contexts with the
timing changes and fixes of sections 3.2 and 6. Figures measured on earlier
RTL name their commit.

1 Release
=========

Release 1.0 has every feature of ``README.md`` except the preamble-free
covariance source, the restricted cyclic-shift sets, the beam-domain front end
and the cell contexts, which were added after it. Its known issues hold no
missing feature, no known data corruption and no hang. Release 1.0 was checked
with the CI targets, with ``make synth-small`` and ``make gls`` on the netlist
of the small build, and with ``make pnr`` unit by unit. The preamble-free
source, the restricted sets, the beam front end and the cell contexts are built
through the whole block, each with its specification, models, RTL and tests in
CI. With the cell contexts, ``make synth-small`` meets setup on the release RTL,
``make gls`` passes on the netlist of commit 26247f8, whose RTL differs from
the release in two lines, and the linked large build meets setup (sections 6
and 7). A one-beat
packet dropped at its first beat stopped the ingress for good; the collision
tests of section 3.2 found it and it is fixed. Whether release 1.0 had the same
hang was not checked.

The repairs of section 3.3 change ``lnt_det``, ``lnt_desc_q``, ``lnt_seq``,
``lnt_ingress`` and ``lnt_rpt``, and a later one the plan store of
``lnt_det``. On the logic of commit 6d376e3 ``make synth-small`` meets setup,
``make gls`` passes and the linked large build meets setup. The four changed
units that ``make pnr`` lays out whole passed their layouts on the RTL of
commit bd1a18d (section 8), and the blocks laid out for ``lnt_det`` are not
changed. The later repairs free the entries of a reset context at once, mend the
TIMEOUT count and TREADY of the ingress, keep a reused entry from the results,
flushes, plan items and beam drain of its ended occasion, and give such an
entry to a push only when no other is free. They change ``lnt_desc_q``,
``lnt_seq``, ``lnt_ingress`` and the plan store of ``lnt_det``. On that logic
(commit 2cc4487) ``make synth-small`` and the linked large build meet setup,
``make gls`` passes, and ``lnt_desc_q``, ``lnt_seq`` and ``lnt_ingress`` pass
their layouts (section 8).

2 Continuous Integration
========================

On a clean clone of commit 0523ab3, with an empty HOME and eight cores shared
with a layout, ``.ci/run`` passed in 52 min 55 s: lint 12 s, elab 36 s,
coverage 1,128 s (365 tests, none failing, 99.4% of lines and 98.9% of
branches, 183 of 183 cover points with 8 exclusions), mutants 609 s (97 rows
run and killed, 1 proved by eqy, 2 waived) and formal 1,390 s, 14,407
processor seconds in all, with 3.1 GB left in ``build/`` and a ccache hit
rate of 36%. It was not run on two cores. The run before it, on commit
5e975de, failed only in ``plan_chan_drop`` (section 11.3) and gave the same
test and coverage figures. The processor seconds of the whole run did not
fall with the build cache below those of commit d5614d9 (14,651), although
that run had 19 tests fewer, so the estimate below of 62 to 67 minutes on two
cores stands unconfirmed, and by the processor seconds alone the run would
take about two hours there.

On a clean clone of commit d5614d9, with an empty HOME and eight cores shared
with two layouts, four proofs and a synthesis run, ``.ci/run`` passed in 53 min
12 s: lint 14 s, elab 36 s, coverage 1,024 s (346 tests, none failing, 99.3% of
lines and 98.9% of branches, 175 of 175 cover points with 8 exclusions),
mutants 976 s (94 rows run and killed, 1 proved by eqy, 2 waived) and formal
1,142 s, 14,651 processor seconds in all, with 1.6 GB left in ``build/``. The
commits after it change documents, port budgets, and the netlist build of
``make gls-smoke``, which leaves the job trace of the top-level testbench out
under a define that no CI build sets. It was not run on two cores. At the
rate of the two-core run below it would take about two hours there.

``.ci/run`` ends with a table of the wall and processor seconds of each
target and the disk left. On a clean clone of commit d549e56 with an empty
HOME, pinned to two cores (``taskset -c 0,1``, so ``nproc`` and ``JOBS`` are
2), ``.ci/run`` passed in 101 min 59 s: lint 15 s, elab 44 s, coverage 2,609 s
(331 tests, 3 of them known failures), mutants 1,756 s (92 rows) and formal
1,695 s, 11,849 processor seconds in all, with 1.4 GB left in ``build/``.
Since then ``make formal`` leaves out ``seq_rpt_abort_d3`` and
``seq_rpt_order_d3`` (``make formal-deep``), and on commit 9dfb086 it passed
in 1,094 s on two cores beside other jobs, so the whole run takes about
92 minutes on two cores. The later commits change documents only.

The ``.ci/run`` of commit 2934917 failed on a full disk. Its coverage
regression kept about 13 GB, because each Verilator build keeps about 200 MB
of precompiled headers and objects and the reset sweeps wrote one coverage
file per simulation. The regression now deletes everything but the
executable of each build once it is built (``--keep-builds`` keeps it), merges
the coverage files of each test, and builds the unit tests of one
configuration once. On four cores beside other jobs with eight jobs, the run of
commit 5bdb906 passed its mutants and formal targets, but six ingress tests
hit their 600 s limit while building under about three times that load, and
it took 12,794 processor seconds.

Most processor time of ``make coverage`` and ``make mutants`` goes to
compiling the Verilator models. A killed mutant fails within a few seconds
of simulation, and in the instrumented regression most unit tests run for far
less time than they build (0.4 s against 354 s for the ``lnt_ingress``
testbench). The top-level builds are the exception, as the small build shared
by 84 sv tests took 177 s to build and about 540 s for their runs. Every model
is therefore compiled through ccache in ``build/ccache``, so that the
top-level model built by the sv tests, by the runners of ``dv/stim`` and by
``dv/tb/run_ctx_edge.py`` is compiled once, and a mutant build compiles again
only the files that its change touched. Tests marked ``quick_build`` in
``dv/tests.list`` compile at -Og in place of -Os, and every mutant row
compiles at -Og with each generated file on its own (``--output-groups 0``).

The processor seconds of fifteen mutant rows, run one at a time with two build
jobs beside other jobs, are given in the following table. The rows ran in the
order of the table, so the first row of each test found nothing of its own in
the cache. Every row was killed by its test before and after the change, with
the same failure message.

====  =====================  ======================  ======  =====  ==================
Row   Test                   Mutated file            Before  After  Compiles reused
====  =====================  ======================  ======  =====  ==================
m112  regs_large             lnt_regs.sv             67.0    41.4   0 of 14
m118  regs_large             lnt_regs_page.sv        63.3    10.6   11 of 14
m120  det_random_short       lnt_det.sv              17.1    17.9   0 of 10
m057  det_random_short       lnt_det_noise.sv        17.9    7.4    7 of 10
m078  flow_smoke_small       lnt_occ_buf.sv          56.8    49.9   0 of 25
m059  flow_smoke_small       lnt_prach_top.sv        50.1    19.6   22 of 25
m074  top_beam_errors_small  lnt_ingress_row.sv      76.0    66.1   0 of 32
m081  top_beam_errors_small  lnt_ingress_row.sv      75.6    56.5   0 of 32
m124  rpt                    lnt_rpt.sv              27.2    19.1   0 of 12
m002  cov_large              lnt_cov.sv              14.8    14.4   0 of 13
m016  ingress_large          lnt_ingress_store.sv    284.8   157.4  0 of 44
m029  ingress_large          lnt_ingress_store.sv    344.9   81.6   42 of 44
m069  regs_cs_set_large      lnt_desc_q.sv           34.2    27.2   0 of 16
m007  white_large            lnt_comb.sv             36.8    31.4   0 of 18
m073  beam_order_small       lnt_beam.sv             7.5     5.4    0 of 1
All                                                  1,174   606
====  =====================  ======================  ======  =====  ==================

A first row of its test took 0.69 of its former time and a later row 0.32,
although m081 reused no compile at all. In the instrumented regression, nine
builds marked ``quick_build`` took 568 s in place of 808 s, and the top-level
build of ``top_ctx_coll_first_beat_small`` took 16 s after ``top_smoke_small``
had built the same model, with all seven compiles taken from the cache. -Og
made five long runs of the small top-level build take 349 s in place of
257 s, so the top-level builds stay at -Os. A finer or coarser
``--output-split`` and one or two Verilator threads changed the processor time
by less than the noise of the shared machine and are left at their defaults.

Whole ``.ci/run`` times were not measured after the change. From the two-core
run of commit d549e56 (1.94 cores busy on average) and the formal time of
commit 9dfb086, the targets take about 5,060 (coverage), 3,400 (mutants),
2,120 (formal) and 120 (lint and elab) processor seconds. With 30 first rows
and 66 later rows, the mutants are estimated at 0.44 of their time, or 0.61
if the later rows of ``regs_large`` and ``ingress_large`` are left out of the
sample. The coverage run is estimated at about 1,600 s less. Of that, 770 s
come from the four top-level builds taken from the cache (the small build as
measured, the large one scaled by its plain build time), and 810 s from the
quick builds (240 s measured, the rest scaled from the former build times of
the other marked tests, less 50 s of slower runs). The cache helps only a
build that starts after the same model has been compiled, which the present
test order gives. That gives about 7,200 to 7,800 processor seconds, or 62 to
67 minutes on two cores.

On a clean clone of commit c97d16b ``.ci/run`` passed in 74 min 3 s on eight
cores with ``JOBS=3``, beside a layout and other jobs. On a clean clone of
commit ccad265 (the release RTL) it passed in 43 min 56 s on eight cores (JOBS
unset) with 213 min of user and 10 min of system CPU time.
At commit 0f99ac3, before the contexts, ``.ci/run``
passed in 19 min 13 s on eight cores on an otherwise idle machine. The time of
each target of that run is given in the following table.

=================  ===========================  =========================
Target             Eight cores, commit 0f99ac3  Two cores, commit 257ee04
=================  ===========================  =========================
``make lint``      14 s
``make elab``      38 s
``make coverage``  491 s                        1,687 s
``make mutants``   476 s                        1,696 s
``make formal``    130 s                        537 s
Whole ``.ci/run``  19 min 13 s                  66 min 13 s
=================  ===========================  =========================

The two-core run used ``taskset -c 0,1`` with ``JOBS=2``, with layouts kept to
the other six cores. Its commit, 257ee04, differs from 0f99ac3 only in the
README, a layout setting and a simplification of the test of the exponent wrap
and of the lock sweep names.

Two commits after 0f99ac3 change more than documents. Commit a803325 drives
every transfer of the register-file testbench through one APB process. It was
checked with the seven ``regs_*`` tests, their instrumented run and the eleven
mutant rows that those tests catch, all passing, and not with a whole
``.ci/run``. For commit f08e590 (``rtl/lnt_det.sv``, ``rtl/lnt_prach_pkg.sv``
and the mutant table) no run is recorded here.

3 Simulation Figures
====================

The cycle figures come from simulation at the cycle level, and latency is
counted from an occasion's last beat to its committed report. The cycle figures
of ``cov_large``, ``cov_free_large``, ``chol_large``, ``white_large`` and
``corr_large`` are printed by those tests and are not judged against their
targets. The figures with the cell contexts come from the ``.ci/run`` of commit
8c0ec2f. The figures are given in the following table. A test named in the last
column runs in ``make test`` and therefore in ``make coverage``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Latency of a back-to-back B4 pair every 212,500 cycles, large build
       (first / second)
     - 106,000 cycles
     - 56,146 / 73,833 worst over three pairs (the same with the cell contexts)
     - ``make test`` (``top_pair_latency_large``)
   * - Latency of the same pair, small build (first / second)
     - 106,000 cycles
     - 22,856 / 33,432 worst over three pairs, 22,851 / 33,432 with the cell
       contexts
     - ``make test`` (``top_pair_latency_small``)
   * - Latency of the same pair with the preamble-free source, large build
       (first / second)
     - 106,000 cycles
     - 42,498 / 60,168 worst over three pairs, 42,498 / 60,173 with the cell
       contexts
     - ``make test`` (``top_pair_latency_free_large``)
   * - Latency of the same pair with the preamble-free source, small build
       (first / second)
     - 106,000 cycles
     - 18,831 / 29,413 worst over three pairs, 18,834 / 29,413 with the cell
       contexts
     - ``make test`` (``top_pair_latency_free_small``)
   * - Whitened output EVM against SciPy float64, loaded condition number up to
       10^4, RTL
     - below -45 dB
     - -54.8 dB worst (one direction, 9.75e3)
     - ``make test`` (``white_accuracy``)
   * - Whitened output EVM against SciPy float64, covariance of the
       preamble-free subcarriers (60 vectors of a B4 occasion of LRA 139, 25 x
       2 of LRA 839, 16 streams), RTL
     - below -45 dB up to 10^4
     - -58.1 dB worst up to 10^4 (9.8e3), -52.2 dB at 3.5e4 (not judged)
     - ``make test`` (``white_accuracy``)
   * - Whitened output EVM of the bit-accurate model over its sweep (up to a
       condition number of 1.1e5)
     - below -45 dB
     - -47.3 dB worst, -52.1 dB up to 10^4
     - ``make test`` (``model_accuracy``)
   * - Whitened output EVM of the bit-accurate model, covariances from 60 and
       50 free-bin vectors at 16 streams and 10 and 25 at 4 streams
     - below -45 dB up to 10^4
     - -57.7 dB worst up to 10^4, -46.3 dB worst above it (1.6e6, not judged)
     - ``make test`` (``model_accuracy``)
   * - Factor L handed to the whitener, EVM
     - below -45 dB
     - -75.0 dB worst, -74.7 dB with the free-bin covariances
     - ``make test`` (``model_accuracy``)
   * - Detection decisions equal to the floating-point model, 2,000 occasions,
       per covariance source, cyclic-shift set and mode
     - 99%, timing within one sample
     - 99.933% of 22,329 decisions: direct mode 99.981%, beam mode 99.826% (64
       ports 99.700%), sequence source 99.935%, preamble-free source 99.926%,
       unrestricted set 99.924%, type A 100% (1,752), type B 100% (793). Timing
       within one sample for 3,290 of 3,291 decisions that both detect (the
       other is a beam-mode occasion of 64 ports, a miss), every shard equal to
       the bit-accurate model word for word
     - ``make detection`` (1,656 s on 4 jobs beside a layout and tests, RTL
       of commit 2cc4487, the current logic, with the same figures as the runs
       on the RTL of commits 9456de5, 256dc26, c9d21e0, bd1a18d, fef560d and
       f92df7c)
   * - Flip-flops behind a disabled clock enable while idle, small / large
       build
     - 95%
     - 96.63% / 98.88%, flip-flop counts of the RTL of commit 2cc4487
     - ``make test`` (``top_power_*``) with ``make power-ffs``
   * - Covariance, 12 symbols, LRA 139, 16 streams
     - 14,400 cycles
     - 14,351
     - ``make test`` (``cov_large``)
   * - Covariance with the preamble-free source, 12 symbols, LRA 139, 16
       streams / 2 symbols, LRA 839, 16 streams
     - 686 / 601 cycles (estimate of the interface specification, section 8)
     - 683 / 597
     - ``make test`` (``cov_free_large``)
   * - Cholesky attempt, 16 streams
     - 1,500 cycles
     - 1,110
     - ``make test`` (``chol_large``)
   * - Combining and whitening, 12 groups, LRA 139, 16 streams
     - 16,200 cycles
     - 15,541
     - ``make test`` (``white_large``)
   * - Correlation, 4 roots x 16 streams x 12 groups
     - 24,600 cycles
     - 24,602
     - ``make test`` (``corr_large``)
   * - Inverse FFT latency, N = 256 / 1024
     -
     - 129 / 469 cycles
     - ``make test`` (``ifft_latency_small``)
   * - Restricted-set occasion from its last beat to its report, one stream and
       one symbol, large / small build (two occasions each)
     - the sum of the phase times of ``doc/interface.rst`` section 8 (6,022 and
       4,914 / 5,979 and 4,867)
     - 5,738 and 4,681 / 5,667 and 4,590 cycles, the bound 1.05 / 1.06 times
       the measured time
     - ``make test`` (``top_rs_time_one_*``)
   * - Restricted-set occasion from its last beat to its report, full stream
       count and two symbols, large / small build
     - same rule (44,619 and 40,599 / 17,343 and 15,371)
     - 44,264 and 40,260 / 17,214 and 15,248 cycles, the bound 1.01 times the
       measured time
     - ``make test`` (``top_rs_time_full_*``)
   * - Scan of a restricted root with 18 zones (type A, NCS 15)
     - 874 cycles (``Scan_r`` of ``doc/interface.rst`` section 8)
     - 834 cycles
     - ``make test`` (``det_rs_time``)
   * - Shift plan of one root, from its shift distance to its zone count
     - a few tens of cycles
     - 11 mean, 38 worst over 49,729 plans
     - ``make test`` (``plan_exhaustive``)
   * - Beam-mode B4 pair at 64 ports into 16 beams every 212,500 cycles, large
       build, from a source that never pauses: pair accepted from the first
       offer of its first beat, each pair inside its slot / each report after
       its own last sample
     - 120,000 / 106,000 cycles, over at least four slots
     - 113,677 cycles for each of four pairs (113,675 from the first beat) /
       56,146 to 56,157 cycles
     - ``make test`` (``top_beam_pair_large``)
   * - Beam-mode B4 occasion at 64 ports (12 symbols, LRA 139) into 16 beams
       (large) and 4 beams (small), from its last beat to its report
     - 106,000 cycles
     - 56,150 / 22,863 cycles
     - ``make test`` (``top_beam_b4_*``)
   * - Beam-mode LRA 839 occasion at 64 ports with 2 symbols, large / small
       build, from its last beat to its report
     -
     - 36,958 / 13,993 cycles
     - ``make test`` (``top_beam_lra839_*``)
   * - Beam accumulation in ``lnt_beam``, rows in random order
     - one beat per two cycles, ``2 x beats + 6 x rows + 50`` cycles per
       packet, drain within 18 cycles (``doc/interface.rst`` section 2.4)
     - 1,728 beats in 48 rows in 3,575 cycles and 6,912 beats in 32 rows in
       13,893 cycles from a source without gaps (bounds 3,794 and 14,066),
       drain of 7 to 8 cycles. The packet with source gaps takes 20,361 cycles
       for 6,912 beats in 192 rows and is not judged against the bound
     - ``make test`` (``beam_order``)
   * - Beam-mode packet that passes, ends at a drop or is cut, from its
       deciding beat to its place in the processing order, against an abort
       of a waiting descriptor of another context, both builds
     - 18 cycles (``doc/interface.rst`` section 5.1)
     - the packet goes first from an abort set up 11 cycles after its TLAST
       beat (8 ports, 2 beams, 3 symbols) and 16 cycles after it with the
       longest drain (16 ports at the full beam count)
     - ``make test`` (``top_beam_enter_order_*``)
   * - Weight lock after a timeout counted while the first beat waits behind
       a packet ended without TLAST, from the cycle in which the count
       reaches TIMEOUT, both builds
     - 4th to 21st cycle (``doc/interface.rst`` section 4.3)
     - writes refused up to cycle 19 behind a cut beam packet, 16 behind a
       dropped one and 4 behind a direct one, over TIMEOUT 1 to 20
     - ``make test`` (``top_beam_lock_wait_*``)
   * - Flip-flops behind a disabled clock enable while the host rewrites a
       weight set, worst cycle, small / large build
     - 95%
     - 95.13% / 97.58% (95.56% / 97.92% on average over the rewrite), flip-flop
       counts of the RTL of commit 2cc4487 (the current logic)
     - ``make test`` (``top_power_beam_*``) with ``make power-ffs``

The power figures combine two measurements. ``top_power_*`` checks in
simulation that every domain enable is off once the block is idle, and
``make power-ffs`` counts the flip-flops behind each enable
(``dv/tests/cases/power_ffs_<build>.txt``). On the RTL of commit 3d4aad4,
2,704 of 80,597 flip-flops are always on in the small build and 2,704 of
242,239 in the large build.

3.1 Cell Contexts
-----------------

The figures of the cell contexts are given in the following table. Each was
measured in both builds by the test named, in the ``.ci/run`` of commit
8c0ec2f unless the row names another commit.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured, large / small build
     - Make target
   * - Rotation: four contexts with different configurations (direct mode at
       the full stream count, beam mode from 64 ports, the preamble-free
       source, a reduced stream count) each send their B4 pair in turn, one
       pair per slot of 212,500 cycles, eight slots, worst latency from the
       last beat
     - 106,000 cycles
     - 73,832 / 33,440 cycles over 16 reports
     - ``make test`` (``top_ctx_rotation_*``)
   * - Shared slot: two contexts send direct-mode B4 pairs at the full stream
       count in one slot, four slots. First pair of the slot, worst latency
       from the last beat (first / second occasion)
     - 106,000 cycles
     - 56,150 / 73,835 and 22,853 / 33,437 cycles
     - ``make test`` (``top_ctx_shared_*``)
   * - Shared slot, second pair of the slot, worst latency from its line-rate
       last beat (first / second occasion), and every report of a slot
       committed before the next slot begins
     - stated, about 123,000 cycles for the fourth occasion in the large build
     - 104,830 / 122,518 and 44,018 / 54,600 cycles, every slot committed before the next
     - ``make test`` (``top_ctx_shared_*``)
   * - Context 0 with every other context idle, B4 pair every 212,500 cycles
       (first / second)
     - 106,000 cycles, figures of the block without contexts
     - 56,146 / 73,833 and 22,851 / 33,432 cycles (preamble-free source 42,498 / 60,173 and 18,834 / 29,413)
     - ``make test`` (``top_pair_latency_*``)
   * - Context 1's ring full, halted by DECERR and disabled after a reset,
       with long reports, while context 0 sends B4 pairs, worst latency of
       context 0
     - 106,000 cycles
     - 73,833 / 33,439 cycles (``.ci/run`` of commit ccad265)
     - ``make test`` (``top_ctx_ring_stuck_*``)
   * - Flip-flops behind a disabled clock enable while idle with every
       context and ring enabled, worst cycle
     - 95%
     - 98.88% / 96.63%, flip-flop counts of the RTL of commit 2cc4487
     - ``make test`` (``top_power_ctx_*``) with ``make power-ffs``

The shared slot reproduces the plan's estimate of the second pair in the
large build (about 123,000 cycles after the fourth occasion's line-rate last
beat). The TREADY holds that the source absorbs are not printed by the test.
The tests ``top_ctx_mixed_*``, ``top_ctx_equal_tags_*``, ``top_ctx_quota_*``,
``top_ctx_reset_*``, ``top_ctx_discard_*`` and ``top_ctx_rst_*`` check the rules
of the interface specification (matching, processing order, quotas, context
reset in every phase, discards and ``rst_ni`` in mid-traffic) against the
bit-accurate model, and ``design_review.rst`` section 7 names the test of each
review case.

3.2 Collisions and Reset Edges of the Cell Contexts
---------------------------------------------------

The tests below place two requests on exact cycles from the ports. A first
run finds the cycle of one event (a write response, a report's last beat or
the first STATUS read that shows a change), and replays of the same
deterministic scenario put the other request in that cycle and in the cycles
around it. Each fails if the observed event moves between runs, and each
checks the outcome against the row of section 5.6 or 5.9 of the interface
specification and every report against the bit-accurate model.

.. list-table::
   :header-rows: 1

   * - Test
     - Requests that meet
     - Result
   * - ``top_ctx_coll_quota_push_*``
     - QUOTA write right after a push of that context
     - pass
   * - ``top_ctx_coll_commit_push_*``, ``top_ctx_coll_commit_tag_*``
     - push of another context, and push with the committed TAG, from 5
       cycles before to 3 after a commit with the pool full
     - pass
   * - ``top_ctx_coll_commit_reset_*``
     - context reset from 3 cycles before to 2 after a commit of its report
     - pass
   * - ``top_ctx_coll_reset_cmd_*``
     - CMD with RESET and PUSH, ABORT or RESUME, and each while resetting
     - pass
   * - ``top_ctx_coll_wlock_reset_*``
     - weight write to a set locked by a resetting context, around the release
     - pass
   * - ``top_ctx_coll_first_beat_*``
     - first beat of the context's packet around its reset
     - pass
   * - ``top_ctx_coll_reuse_tag_*``
     - packet with a tag that a push after the reset reuses
     - pass
   * - ``top_ctx_coll_order_*``
     - two contexts' reports complete while a third context's burst is held
     - pass
   * - ``top_ctx_coll_push_beat_small``, ``top_ctx_coll_enable_beat_small``
     - first beat from 4 cycles before to 5 after a push, and around a write
       that clears CTRL.ENABLE, also inside an open packet
     - pass
   * - ``top_ctx_coll_abort_reset_small``, ``top_ctx_coll_drop_reset_small``
     - context reset 1 to 100 cycles after an abort or a drop of an occasion
       waiting for its detector job, then a push that reuses its entry
     - pass
   * - ``top_ctx_coll_drop_short_small``
     - one-beat packet dropped at its first beat, then the next packet
     - pass
   * - ``top_ctx_edge_*``
     - push and register write exactly in the first cycle after ``RESETTING``
       falls and in the cycle before, in mid-traffic, also after a slow write
       response
     - pass
   * - ``top_ctx_unknown_small``, ``top_ctx_single_small``
     - builds with 2 and 1 contexts, packets of contexts 2 and 3 and a change
       to context 2 inside a packet
     - pass
   * - ``top_ctx_wait_*``
     - the writer's service rule judged at the ports while rings wait
     - pass

Before the fixes of this release, ``top_ctx_coll_commit_push_*`` and
``top_ctx_coll_commit_tag_*`` accepted a push set up two cycles before the
producer index moved, ``top_ctx_coll_commit_reset_*`` left IRQ_STATUS.REPORT
set after a reset that met a commit, and ``top_ctx_edge_*`` accepted a push
made in the last cycle in which STATUS still read ``RESETTING``, and
``top_ctx_coll_drop_short_small`` hung: a one-beat packet dropped at its first
beat left the ingress waiting for a TLAST that it had already taken, so no
later packet was accepted (now also a case of ``ingress_small`` and
``ingress_large``). A reading of
the pool, ingress, register page and writer RTL against the specification
found four more faults, each now a unit test: an entry decided by the ingress
in the reset cycle returned to the pool before it settled
(a case of ``desc_q_small``), STATUS counted a push one cycle after
PUSH_RESULT showed it (another case of ``desc_q_small``), RING_PROD moved one
cycle after REPORT (``rpt_prod_at_report``), and events of the writer in the
first cycles of a reset set interrupt bits (``regs_reset_events_small``). A
CFG write with bit 1 set also set IRC_BYPASS (``regs_*``). All are fixed.

3.3 Flushes, Context Resets and Port Rules
------------------------------------------

The tests in the following table check rules of the interface specification
around detector jobs, context resets, the AXI4 write channels, TIMEOUT and
TREADY. Each was run on the RTL of commit 60fb40d, where it failed as the
last column gives, and passes on the RTL of this release. The top-level
tests take their expected reports from the bit-accurate model, and the unit
tests from their own models.

.. list-table::
   :header-rows: 1

   * - Test
     - Rule and stimulus
     - Failure on the RTL of commit 60fb40d
   * - ``top_ctx_flush_wrap_*``, ``det_flush_wrapped``
     - 5.2, an abort of an occasion whose detector job sits in a wrapped slot
       of the job queue, with 0 to 3 occasions ahead of it
     - ``PendingNotQueued_A``, and with the assertions off the wrong occasion
       reported ABORTED
   * - ``top_ctx_reset_wrap_*``, ``det_reset_wrapped``
     - 5.9, a context reset of the same occasion
     - ``CommitLive_A``, and with the assertions off a stale header in the
       ring after the reset
   * - ``top_ctx_reset_kill_*``, ``det_reset_sweep``,
       ``det_small_reset_sweep``, ``det_rs_reset_sweep``
     - 5.9, a reset of the context of the occasion in detection, every 13
       cycles over the detector phase and every cycle within 32 cycles of
       each offset that failed (463 offsets in the small build, 468 in the
       large)
     - the next occasion never reported, or reported with the records of
       the reset one
   * - ``top_ctx_reset_pool_large``, ``desc_q_*`` (full pool case)
     - 3.2 and 5.9, four pushes of a reset context into a full pool, right
       after RESETTING falls
     - the fourth push refused with QUEUE_FULL
   * - ``top_axi_wfirst_*``, ``rpt_aw_after_w``, ``rpt_w_after_aw``
     - AMBA AXI4 A3.3.1, a memory that raises AWREADY only once it has seen
       write data of the burst, and one that also takes data only for a
       burst whose address it has
     - AWVALID held for 1,000 cycles with WVALID low, no report written
   * - ``top_abort_open_large``, ``ingress_abort_while_open_small``
     - 5.1, an abort of a waiting descriptor while another context's packet
       is open, at four points of that packet
     - the ABORTED report written after the open packet's report
   * - ``top_timeout_gap_*``, ``ingress_timeout_gaps_small``
     - 2.3, TIMEOUT 1, 2, 3, 4, 7 and 16 against gaps of TIMEOUT - 1 and
       TIMEOUT cycles
     - TIMEOUT 1 never fired
   * - ``top_missing_stream_*``, ``ingress_missing_stream_small``
     - 2.3, 1 to 8 descriptors completed as MISSING_DATA ahead of a packet
       sent without gaps, with the datapath idle and busy
     - TREADY low inside the packet for up to 31,005 cycles
   * - ``top_reset_burst_*``, ``rpt_reset_window``
     - 5.9, a context reset placed on every cycle around each burst decision
       of the context's report
     - a burst into the reset context's ring issued in the second cycle
       after the access phase

The tests in the following table check three further rules. Each failed on
the RTL of commit e2e41ee as the last column gives, and passes on the RTL of
this release. The top-level tests were written from the interface
specification and the top-level ports only.

.. list-table::
   :header-rows: 1

   * - Test
     - Rule and stimulus
     - Failure on the RTL of commit e2e41ee
   * - ``top_timeout_first_gap_*``, ``ingress_timeout_first_beat_*``
     - 2.3, TIMEOUT 1, 2, 3, 5, 16, 1,000 and 4,096 against gaps of TIMEOUT - 1
       and TIMEOUT cycles right after the first beat, after beat 2, in mid-row
       and before the last beat (56 occasions per build), and in the unit test
       also right after a first beat that follows a packet without TLAST and
       behind the second beat after such a tag change, where TREADY is low in
       the first cycle of the gap
     - a gap of TIMEOUT cycles right after the first beat reported OK (7 of
       56 cases in each build)
   * - ``top_ctx_reset_full_pool_large``, ``top_ctx_reset_pool_sweep_*``,
       ``desc_q_*`` and ``seq_*`` (reuse cases)
     - 3.2 and 5.9, QUOTA 4 in each of four contexts and the pool full, a
       reset of context 1 placed over the life of its occasion X (187 resets
       in the large build, 196 in the small) with X behind, ahead of, or
       dropped behind a long occasion L of context 0, then QUOTA pushes of
       context 1 and every report of every context checked against the model
     - the fourth push refused with QUEUE_FULL whenever the reset fell while
       L was in processing with X complete or dropped behind it (37 and 35
       resets)
   * - ``top_reset_missing_*``, ``ingress_first_beat_reset_*``
     - 5.6, a reset of the context in the access phase of the acceptance of a
       first beat, or the cycle after, where that beat follows a packet
       dropped at its only beat, also with both packets in the reset context
     - DISCARDS 1 and IRQ_STATUS.DISCARD set, expected 0

The entries of a reset context are now freed when the reset ends. A killed
job of the context still held in the detector or in the job register, and a
result of it still queued in the sequencer, are marked stale there, so they
leave without settling anything and a new occasion of the entry waits for
the held job to leave before its own job is issued (3.7 of
``doc/design.rst``). TREADY is now held low while a beat with TLAST is in the
input register, so a first beat behind a one-beat packet is judged in the
cycle after it is accepted, and the TIMEOUT count runs at the port from the
acceptance of a first beat.

Two further faults of the freed entries were found by reading the RTL. The
tests that place them failed on the RTL of commit 04a2b3a and pass on this
release. ``top_ctx_stale_held_*`` (``dv/stim/stale_result_cases.py``) ends a
reset of context 1 while the ABORTED result of its occasion is still in the
ingress, behind a result FIFO held full by a long occasion of another
context, and pushes the freed entry again. An abort of the new occasion
merged with the old owed result, after which no ingress result left
(``DecidedOnce_A`` failed), and in beam mode the old result released the
weight lock of the new occasion (WSTATUS read 0x2 where 0xA was expected).
The ingress now keeps a reused entry waiting until that result has left
(interface 5.9). ``top_ctx_pending_reuse_*`` aborts an occasion after its
correlator start while its job waits for the job register, and resets its
context before the job is taken. The flush left a pending bit in the
detector, which aborted the next occasion of the entry (ABORTED where the
model gives OK). A flush now leaves the mask of ``lnt_seq`` only once the job
of its entry has been taken. ``top_ctx_pending_sweep_*`` places that abort
on every cycle from 3 before to 4 after the correlator start and from 10
before to 3 after the job take, with the reset 2 cycles, 24 cycles or a report
after it, and at coarser points beside them (97 runs per build). The abort
left the pending bit only when it came 3 cycles before the job take (11 runs
per build), and for those the reset is placed at every distance from 2 to 10
cycles.

``top_ctx_stale_held_*`` and ``top_ctx_stale_skip_*`` run each case once
without delay, then with the new abort, push or first beat at 11 cycles from
4,000 cycles before the AWVALID rise of the lead report to 30 cycles after it,
and with the reset written at 6 cycles from 5 before that rise to 2 after it.
Context 3 holds every other queue entry, so the new occasion takes the entry
of the held result. In ``top_ctx_stale_skip_*`` the reset context pushes
three entries and sends the packet of the third, whose first beat waits in
the input register while the held result is in the ingress and then
completes the two older entries as MISSING_DATA. TREADY falls behind the
second beat in 7 of its 18 runs in both builds, for first beats taken from
22,573 (large) or 5,867 (small) cycles down to 3 cycles before the rise.

Three more faults of the freed entries were found, one by a probe after
reading the RTL and two by tests written from the specification. Each test
below failed on the RTL of commit 84f9362 and passes on the current logic.

* ``top_ctx_plan_reuse_*`` (``dv/stim/reuse_cases.py``). An occasion X of
  context 1 waits in detection behind a long occasion of context 0, is
  aborted, and context 1 is reset, so its entry is freed while X's silenced
  job is still queued in the detector. A restricted-set occasion pushed into
  that entry sent its plan items while its own job waited, and the plan store
  of ``lnt_det`` dropped every one as the rest of X's plan. The occasion was
  never reported and the detector stopped (watchdog). A silent job whose
  context is no longer resetting now marks its slot stale, a kept entry of a
  stale slot drops nothing, and the rest of a plan that a reset silences is
  dropped when the kill comes. The test runs six variants per build.
* ``top_ctx_beam_drain_*`` (``dv/stim/beam_drain_cases.py``). While a dropped
  beam-mode packet of context A drained, a discarded first beat of context B
  took over the context register of the ingress, so ``RESETTING`` of A fell
  while GATED still showed the beam datapath running, and ``STATUS.IDLE`` of
  B read 0. A push of A right after that fall failed ``ReleaseSeen_A``. The
  ingress now keeps the context of the live packet in a register of its own.
* ``top_ctx_reuse_other_*`` and ``top_ctx_stale_held_*``. After a reset that
  left a result in the ingress, a push of another context took the freed
  entry although other entries were free, and a first beat of a context was
  held whenever any of its waiting entries was held, so its packet stalled
  for 4,812 (small) and 21,559 (large) cycles behind the lead report. A push
  now takes such an entry only when no other is free, and a first beat waits
  only when its decision takes one (interface 5.9). With the pool full, a
  beam-mode push written in the cycle in which the entry's old drop result
  left the ingress failed ``ReleaseSeen_A``, although the lock held. That
  result no longer counts as a release of an entry being written.

``top_ctx_reuse_flush_*`` aborts a new occasion in a reused entry with three
other flushes queued ahead of its own, and passes on both logics.

The sequencer testbench reuses entries beside stale items in three directed
cases. In the first, two held reports fill the detector, the job register
holds a job of context 1, and an error result at the head of the result FIFO
waits for the register with a result of context 1 behind it. The reset of
context 1 leaves that result and the job stale, and both entries are pushed
again before either item has left. In the other two, a held report keeps a
job of context 1 in the detector past the reset of its context, its entry is
pushed again with an error result or a good occasion, and that occasion is
aborted while its job waits for the stale one, so its flush waits in the
mask. Every report is checked against the testbench model, which also fails
a settle of an entry whose context is not resetting. With coverage on,
``seq_large``, ``seq_small`` and ``seq_small_seed7`` each reach
``StaleResultReuse_C`` once and ``StaleHeldFlushWaits_C`` in 103 to 157
cycles, so both cover points are no longer excluded. Scratch copies of the
RTL that send the flush past the stale job or settle the entry when a stale
result leaves, with the assertions that guard them removed, or that never
mark a queued result stale, failed these cases at seeds 7 and 11 on a wrong
report status or a wrong settle.

The testbench holds report starts while a directed case waits for an
occasion to reach detection. A walk-only occasion has no transform to wait
for, so the detector model could start its report in the cycle its slot was
freed, and the wait never saw the occasion in detection. This stopped
``seq_small`` at seed 7 and the directed aborts at seeds 20, 28 and 35.
``seq_small`` now also runs at seed 7 (``seq_small_seed7``), and outside the
test list it passed at seeds 1 to 60, and ``seq_large`` at seeds 1 to 30.

With ``top_reset_burst_*`` the check of the testbench memory that judges an
AW handshake against a context reset now keeps the time of the clock edge,
which removed false failures in the access cycle and changes no expectation.
The write-first memory raises AWREADY also once a beat of the waiting burst
has been taken, because a subordinate that waits for write data it has
already taken would stop any manager.

The tests ``top_reset_missing_*``, ``top_reset_missing_busy_*``,
``top_abort_missing_*``, ``top_abort_missing_busy_*`` and
``top_abort_younger_busy_*`` (``dv/stim/no_data_cases.py``) push one to eight
descriptors of context 1 that are never sent and then one whose first beat
decides them as MISSING_DATA. A CMD.RESET or CMD.ABORT of context 1 is placed
on every cycle from 3 cycles before that first beat to the first write
response of context 1 with the datapath idle, and from -3 to +24 cycles and at
32 to 300 cycles with a long occasion of context 0 ahead in the processing
order. The reset tests check that nothing of the ended descriptors reaches the
ring, that QUOTA pushes are accepted once RESETTING falls and the next one is
refused with QUEUE_FULL, and the reports of those pushes. The abort tests
check that the abort takes the oldest descriptor whose report has not
started, whether it waits or was completed as MISSING_DATA, and that an abort
naming the younger descriptor misses. With the datapath idle the abort hits
up to 9 cycles after the first beat and misses from 10 cycles on, once the
header of the oldest report has left the detector.

These runs found two faults. A reset whose pulse met the first offer of that
header fired ``RecStable_A`` in ``lnt_prach_top``, because the detector takes
the record back when the reset kills its job. The writer is built for this
(its store drops every record of a resetting context), so the record checks
now name that case (``RecKilled_A`` and, in ``lnt_det``,
``RecordTakenBack_A``, with the detector test ``det_reset_held``). The second,
a first beat behind a packet dropped at its only beat judged four cycles
after it was accepted, is mended as the table above gives.

The detector tests ``det_abort_reset_sweep`` (unrestricted) and
``det_rs_abort_reset_sweep`` (restricted) reset a context while its job
accumulates and let an abort flush of the job queued behind it act in the same
cycle, over 0 to 475 and 0 to 1,160 cycles of accumulation, with an
unrestricted job after the pair in every other episode of the restricted
test. On the RTL of commit e9c6cc9 the restricted test stopped at its cycle
watchdog with 278 records outstanding, because the rest of the killed job's
plan stayed on the plan channel and the next unrestricted occasion never
started. The plan store now keeps the entry of a killed accumulating job
beside that of the abort target. A plan item of a reused entry that arrived
in the very cycle in which its job is pushed would be dropped by that rule.
By reasoning this does not happen in the block. A job that finds room in the queue enters
before the first item of its plan, and a job that waits at a full queue enters
only after a newer job has taken the slot of the killed job, which forgets the
kept entry. The assertion ``PushedItemNotDropped_A`` of ``lnt_det_plan`` fails
if an item of an entering job meets a kept entry while no job accumulates. On
a scratch detector scenario, which reuses the entry of a restricted job
aborted in its second root and offers the first item with the job, it fails
in the cycle of the push, one cycle before ``ZoneCount_A`` fails on the zone
item that follows the dropped root item. The scenario is not kept, because
the block cannot produce it. In the detector tests an item comes in the push
cycle of its job 70 times, 18 of them while the entry of another killed job
is kept. In the smoke, abort and context-reset tests of the small build it
never does, and no proof covers the case.

The detector test ``det_rs_plan_full_queue`` holds the report of an ordinary
job while the job behind it is killed. In the three episodes that job is a
restricted job accumulating, killed by a context reset and then by an abort
of it, and last a job past accumulation hit by an abort. Two failed jobs then
fill the queue, so no job accumulates, and a restricted occasion waits outside
the full queue while its plan items arrive. Its records are compared with the
model once its job enters. The test fails unless two such waits met the
entry of a killed accumulating job kept and two met that of an abort target.
It passes on the RTL, and mutant m128, which drops every plan item of another
entry while no job accumulates, stops it at the cycle watchdog.

``top_ctx_reset_pool_large`` places its resets 6,000, 14,000 and 20,000
cycles after the last beat of the reset context's occasion, waits chosen for
the present processing time of the detector.

The reset of ``top_ctx_reset_kill_*`` was also placed on every cycle from
the last beat of X to its first write response, outside CI, with ``python3 -m
dv.stim.ctx_flush_cases reset_kill --step 1`` and the seeds of the CI lines,
so X and the cycle of its last beat are those of CI. Every run passed, as the
following table gives. The CI lines are centred on every offset at which
these sweeps failed with the kill hold of ``lnt_det`` (the repair of
``top_ctx_reset_kill_*`` in the table above) taken out: 1814, 1942, 1952, 2316
and 2680 in the small build, and 1885, 2013, 2023, 2387 and 2751 in the large.

.. list-table::
   :header-rows: 1

   * - Build
     - Offsets after the last beat of X
     - Runs passed
     - RTL
     - Time of one core
   * - small, ``--streams 4 --contexts 1``
     - 1 to 3,076
     - 3,076 of 3,076
     - commits e9c6cc9 and 8276cc9
     - 260 s (609 s beside layouts)
   * - large, ``--streams 16``
     - 1 to 3,139
     - 3,139 of 3,139
     - commit e9c6cc9
     - 379 s

The writer test ``rpt_reset_edges`` places the reset pulse of a context on
each of 40 cycles from the ring enable of a two-burst report, once with OKAY
responses and once with SLVERR on the first burst, and on each of 30 cycles
while a consumer frees room for a report that waits behind a full ring. The
pulse thus meets an address handshake, a data beat, a write response, a bus
error, a commit, a reload while halted and a consumer index write in its own
cycle or the cycle before, and the test fails if one of these never met it.
Assertions in ``lnt_regs`` and ``lnt_rpt`` check that the ring enable is low
from the pulse on and that no report or burst of a resetting context is taken.

4 Detection Set
===============

The detection set of ``make detection`` is a documented mix of 2,000 occasions
(``dv/tests/cases/detection.json``), in 10 shards of 100 occasions in each
build. Every shard compares each RTL report word for word with the bit-accurate
model, and ``make test`` runs the first 12 occasions of one shard in each
build.

4.1 Direct Occasions
--------------------

The figures of this section are those of the set before the beam-mode occasions
were added. Section 4.2 gives the set with them, whose direct part is the first
60 occasions of every shard of this one. Of the 2,000 occasions, 1,440 use the
sequence source and 560 the preamble-free source, 1,600 the unrestricted set
and 400 a restricted set, and 52% run at the full stream count of their build.

The sequence-source occasions have rank-one, rank-two and comb-2 interferers 0
to 20 dB above the strongest preamble, up to four fading UEs, B4 occasions, and
LRA 839 both at full stream count and on one stream. The preamble-free
occasions carry noise and interferers over the whole row, and every preamble
has the frequency error of the covariance source study (section 5.1). The
restricted-set occasions are 100 of each type at full stream count and 100 of
each on fewer streams, with high-speed users at offsets of up to 2 spacings of
either sign, 40% with an interferer and one in five with the preamble-free
source where its vector count allows. The first 80 occasions of every shard are
those of the set before the restricted sets were added.

All 20 shards passed. ``make detection`` prints the agreement with the float
model per covariance source and per cyclic-shift set, as given in the following
table.

=======================================  ==========================  ========================  ==========================  ============  ==========
Figure                                   Sequence source             Preamble-free source      Unrestricted set            Type A        Type B
=======================================  ==========================  ========================  ==========================  ============  ==========
Occasions, at full stream count          1,440, 764                  560, 284                  1,600, 848                  200, 100      200, 100
Decisions equal to the float model       99.971% (13,719 of 13,723)  99.949% (5,925 of 5,928)  99.959% (17,099 of 17,106)  100% (1,752)  100% (793)
Occasions with interferers               99.967%                     99.915%                   99.948%                     100%          100%
Decisions where the float model detects  100%                        100%                      100%                        100%          100%
Decisions where it does not              99.966%                     99.935%                   99.951%                     100%          100%
Timing within one sample                 100% (1,938)                100% (1,277)              100% (2,915)                100% (179)    100% (121)
Ghost position equal to the float model  100% (239)                  100% (61)                                             100% (179)    100% (121)
=======================================  ==========================  ========================  ==========================  ============  ==========

In each of the 7 differences the RTL detects and the float model does not, at
the same timing, in unrestricted occasions with and without interferers, which
looks like decisions at the margin of the threshold. The run was made on the
RTL of commit 8a0c27a, the final RTL of the block at that time, and took 383 s
on 3 jobs on a shared machine.

4.2 Beam-Mode Occasions
-----------------------

The detection set holds 400 beam-mode occasions of the 2,000. 200 have 64 ports
into the 16 beams of the large build and 200 have 16 or 32 ports into the 4
beams of the small build, each with a weight set of its own and random row
orders, with up to two interferers 0 to 20 dB above the strongest user inside
and outside the chosen beams (``dv/tests/cases/detection.json``). They are
placed at random among the first 80 occasions of each shard, whose direct
occasions of the mix fell from 80 to 60, the first 60 of the earlier set. All
20 shards matched the bit-accurate model word for word.

The float model forms the beams in float64 and scales each beam by the stream
exponent rule of ``doc/interface.rst`` section 2.5, as it scales direct streams
by the rule of section 2.2, because the loading is added after every stream is
aligned to its own exponent. The agreement with the float model per mode is
given in the following table.

.. list-table::
   :header-rows: 1

   * - Figure
     - Direct mode
     - Beam mode
     - 64 ports into 16 beams
     - 16 or 32 ports into 4 beams
   * - Occasions
     - 1,600
     - 400
     - 200
     - 200
   * - Decisions equal to the float model
     - 99.981% (15,434 of 15,437)
     - 99.826% (6,880 of 6,892)
     - 99.700% (3,656 of 3,667)
     - 99.969% (3,224 of 3,225)
   * - Timing within one sample
     - 100% (2,529)
     - 99.869% (761 of 762)
     - 99.772% (438 of 439)
     - 100% (323)
   * - Decisions equal to the float model with each beam at the smallest
       exponent that holds it (information)
     -
     - 98.984%
     - 98.173%
     - 99.907%

Direct mode and the 16 and 32 port occasions meet the 99% target and the timing
rule. The 64-port occasions meet the 99% agreement but not the timing rule. One
of 439 detections that both models make (shard 16_03, occasion 73, preamble 54)
is placed at sample 612 by the block and at 1,168 by the float model. Its two
largest peaks lie within 0.12% of each other, and the rounding of the
accumulation decides between them.

Rounding half up at every step, as the first run of the set did on the RTL of
commit 16d29e0, biased each beam word by up to a quarter of its last place per
port row whose exponent lies below the word's. It left 3 of 744 detections out
of timing and the 64-port occasions at 98.9% agreement. The accumulation rounds
half to even from commit fef560d, and the set was run again on the RTL of
commit f92df7c with the restricted occasions at drawn positions of their
shards. It was run again on the RTL of commit fef560d, the final RTL, with the
same figures, and that run is the one in the table. The run on the final RTL
took 739 s on 2 jobs beside a layout. With each beam at the smallest exponent
that holds it, the loading weighs the beams differently from the block and the
agreement drops to 99.0%, as the last row of the table shows.

4.3 Positions of the Restricted Occasions
-----------------------------------------

The restricted occasions stand at positions of their shard drawn by a generator
of their own, so unrestricted occasions also follow restricted ones. The
occasions themselves and the mix are unchanged. After this change shard 0 of
each build was run by ``python3 -m dv.stim.detection_run --shards 1`` (200
occasions, 40 of them restricted at drawn positions, 808 s on 2 jobs beside
other work). Every report matched the bit-accurate model and all 1,994
decisions agreed with the float model. ``top_detection_*`` (12 occasions of
shard 0 of the large build and shard 1 of the small build, 2 restricted in
each) passes too. The full set of ``make detection`` was run
with the drawn positions on the RTL of commits f92df7c and fef560d, and its
figures in section 3 and section 4.2 come from those runs.

5 Studies
=========

The three studies run in the float model only, outside CI. None was run again
on the final RTL (section 12).

5.1 Covariance Sources
----------------------

``make gain`` (``dv/stim/gain_study.py``) compares the two covariance sources.
Every occasion has 16 streams, LRA 139 with 12 symbols and two roots or LRA 839
with 2 symbols and one root, and is evaluated with the IRC bypass and with each
source at a LOAD of 64, 512, 4,096 and 16,384. Each PRACH symbol window is
synthesized in the time domain at four times the row width. Every preamble has
an oscillator error of 0.1 ppm at 2 GHz (200 Hz of either sign) plus a Doppler
shift drawn up to 185 Hz (100 km/h at 2 GHz). The OFDM interferers have a
normal cyclic prefix, and their symbol boundaries fall at a random offset
inside the PRACH windows, so their energy leaks across the row. PUSCH has the
PRACH spacing for LRA 139 and 15 kHz for LRA 839. One or two target preambles
with flat Rayleigh fading lie 20 to 30 dB below the noise per subcarrier and
stream. The cases are listed in the following table, with levels in dB above
the strongest target preamble per subcarrier.

.. list-table::
   :header-rows: 1

   * - Case
     - Disturbance
     - Level
   * - none
     - Noise only
     -
   * - a
     - Wideband rank-one interferer
     - 20 to 40 dB
   * - b
     - Own-cell PUSCH of two users, on the two resource blocks either side of
       the allocation
     - 0 to 20 dB
   * - b+
     - As b
     - 20 to 40 dB
   * - c
     - Neighbour-cell preamble of a root outside the root list, with its own
       frequency error
     - 10 to 30 dB
   * - d
     - Neighbour-cell PUSCH on the interior resource blocks only (3 to 8 of 12,
       or 1 to 4 of 6)
     - 20 to 40 dB
   * - e
     - Weak user 20 to 30 dB below a strong user, signatures correlated by 0.95
     -
   * - e+
     - As e, with THRESHOLD four times the study value
     -

A target counts as detected within two samples of its delay. The false-alarm
rate covers the other preambles searched, leaving out the strong user of case
e. THRESHOLD follows the noise-only rule of the detection set. The best point
of a source is its LOAD with the highest detection among those with at most 10%
false alarm, and a source wins a case when it leads by more than 3 points. The
results of 200 occasions per row are given in the following table as detection
and false alarm in percent. The run of 4,800 occasions took 372 s on 3 jobs on
the shared machine.

=================  ====  ===========  ===================  ========================  ========
Format             Case  IRC bypass   Sequence, best LOAD  Preamble-free, best LOAD  Winner
=================  ====  ===========  ===================  ========================  ========
LRA 139, 15 kHz    none  74.0 / 0.9   73.0 / 0.8 (16384)   75.0 / 1.6 (4096)         tie
LRA 139, 15 kHz    a     33.6 / 78.6  62.9 / 1.0 (64)      64.0 / 2.7 (64)           tie
LRA 139, 15 kHz    b     71.0 / 0.8   70.4 / 0.7 (16384)   71.0 / 1.1 (16384)        tie
LRA 139, 15 kHz    b+    70.6 / 1.6   70.3 / 0.9 (16384)   71.0 / 6.2 (64)           tie
LRA 139, 15 kHz    c     52.9 / 55.4  64.0 / 1.7 (64)      none                      sequence
LRA 139, 15 kHz    d     35.5 / 63.5  63.8 / 1.9 (512)     none                      sequence
LRA 139, 15 kHz    e     47.0 / 51.7  5.5 / 3.8 (512)      none                      sequence
LRA 139, 15 kHz    e+    0.5 / 0.9    0.0 / 0.2 (64)       0.5 / 0.9 (64)            tie
LRA 139, 30 kHz    none  73.6 / 1.0   72.6 / 0.9 (16384)   73.3 / 4.6 (64)           tie
LRA 139, 30 kHz    a     33.7 / 82.3  65.3 / 0.8 (64)      65.7 / 3.0 (64)           tie
LRA 139, 30 kHz    b     68.7 / 1.1   68.1 / 1.1 (16384)   69.0 / 4.9 (64)           tie
LRA 139, 30 kHz    b+    64.1 / 2.0   63.4 / 0.8 (64)      67.2 / 5.2 (64)           free
LRA 139, 30 kHz    c     46.2 / 61.7  63.5 / 3.2 (512)     none                      sequence
LRA 139, 30 kHz    d     41.5 / 60.7  65.0 / 1.3 (64)      none                      sequence
LRA 139, 30 kHz    e     52.0 / 50.8  3.0 / 3.4 (512)      none                      sequence
LRA 139, 30 kHz    e+    0.0 / 0.9    0.0 / 0.1 (64)       0.0 / 0.8 (64)            tie
LRA 839, 1.25 kHz  none  88.6 / 2.0   88.2 / 1.7 (16384)   89.9 / 6.4 (4096)         tie
LRA 839, 1.25 kHz  a     18.4 / 93.8  88.1 / 1.9 (64)      none                      sequence
LRA 839, 1.25 kHz  b     86.0 / 2.2   85.6 / 1.9 (4096)    86.3 / 5.2 (4096)         tie
LRA 839, 1.25 kHz  b+    87.4 / 5.2   86.4 / 2.0 (64)      86.7 / 3.0 (16384)        tie
LRA 839, 1.25 kHz  c     60.8 / 55.0  81.7 / 2.4 (64)      none                      sequence
LRA 839, 1.25 kHz  d     27.1 / 90.2  83.7 / 2.3 (64)      none                      sequence
LRA 839, 1.25 kHz  e     58.5 / 45.8  none                 none                      neither
LRA 839, 1.25 kHz  e+    0.5 / 17.8   0.0 / 0.3 (64)       none                      sequence
=================  ====  ===========  ===================  ========================  ========

The figures bear on the limits of ``doc/interface.rst`` section 9 as follows.

- Edge bins only: confirmed. A foreign-root preamble (c) and interior PUSCH (d)
  pass the preamble-free whitening, whose false alarms (55% to 92%) stay within
  a few points of the IRC bypass at every LOAD, while the sequence source keeps
  them below 4% with 63% to 84% detection.
- Over-weighted leakage from the adjacent resource blocks: not seen at 16
  streams. With own-cell PUSCH up to 40 dB above the preamble (b, b+) the
  preamble-free source detects as well as the sequence source or better (67.2%
  against 63.4% at 30 kHz), with false alarms of 1% to 6% against 2% or less.
- Frequency error leaking the preamble into the free bins: confirmed, but
  small. In case e the strong user's median peak over the noise floor is 26.9
  dB with the preamble-free source at LOAD 64 and 27.4 dB with the IRC bypass
  at LRA 839, and 20.1 dB against 20.2 dB at 15 kHz. The sequence source takes
  it down to 16.2 dB and 9.5 dB.
- Few vectors need more loading: confirmed. Without disturbance the
  preamble-free source raises false alarms at LOAD 64 to 4.2% and 4.6% (60
  vectors) and 21.4% (50 vectors of LRA 839), against below 2% for the sequence
  source, and LOAD 4,096 or more brings them back to 6.4% or less. Under a
  wideband interferer at LRA 839 no LOAD stays within 10% false alarm, because
  low loading follows the noise of the estimate and high loading leaves the
  interferer.

The claim that a strong user no longer whitens away a weaker user of similar
signature holds for the weak user alone. The preamble-free source finds it in
46% to 61% of occasions (e) against 2% to 14% with the sequence source at LOAD
64 and 512. The strong user's correlation sidelobes then give 45% to 53% false
alarms, as with the IRC bypass, on the other root at LRA 139 and at the shifts
of the frequency-error ghost at LRA 839. Four times the threshold (e+) removes
them and the weak user with them, so neither source serves case e at these
levels.

5.2 Restricted Sets Against Frequency Offset
--------------------------------------------

``make doppler`` studies the restricted sets. The float model plans the shifts
from the case tables of the standard independently of the bit-accurate model
and agrees with it for every shift distance and every NCS from 15 to 839. Each
occasion holds one Rayleigh user with 8 paths at LRA 839 and 1.25 kHz, with a
Doppler spread of 0.05 spacing across symbols, at -15 - 5 log10(streams x
symbols) dB per subcarrier and stream, NCS 46, WINDOW 2 and LOAD 64. "Main" is
the switch of the model for the unrestricted zone rule on the restricted shifts
(no combining, one term, no ghost windows), which exists in the model only.

The THRESHOLD of every set and shape was first chosen for a false-alarm rate of
1e-3 per zone on 1,500 noise-only occasions (at least 63,146 zones per entry).
A host sets THRESHOLD for its set, stream count and symbol count from the
following table, in unsigned Q8.8 with the ratio in parentheses.

===================  ====================  =====================  ===================  ====================  ====================
Set                  16 streams, 1 symbol  16 streams, 2 symbols  4 streams, 1 symbol  4 streams, 2 symbols  4 streams, 4 symbols
===================  ====================  =====================  ===================  ====================  ====================
Unrestricted         614 (2.40)            489 (1.91)             1191 (4.65)          823 (3.21)            618 (2.41)
Type A, main window  605 (2.36)            488 (1.91)             1166 (4.55)          816 (3.19)            612 (2.39)
Type B, main window  602 (2.35)            491 (1.92)             1144 (4.47)          813 (3.18)            615 (2.40)
Type A, combined     436 (1.70)            379 (1.48)             689 (2.69)           539 (2.11)            442 (1.73)
Type B, combined     392 (1.53)            349 (1.36)             564 (2.20)           460 (1.80)            395 (1.54)
===================  ====================  =====================  ===================  ====================  ====================

At 5 kHz (``--spacing 5k``, NCS 38 and 36) every entry lies within 4% of these.
The detection and false-alarm rates in percent at that THRESHOLD, without
interferer and over 300 occasions per cell, are given in the following table
against the uplink frequency offset in subcarrier spacings. The false-alarm
rate is per zone. From half a spacing on, the false alarms of the unrestricted
set rise to 3% to 9% while those of the restricted sets without combining stay
near zero, because the restricted shifts keep the positions a user moves to
clear of the other zones of its root.

=================  ===================  ============  ===========  ===========  ===========  ===========  ===========
Streams x symbols  Set                  0             0.5          1            1.5          2            2.5
=================  ===================  ============  ===========  ===========  ===========  ===========  ===========
16 x 1             Unrestricted         99.7 / 0.08   79.0 / 4.59  4.3 / 5.69   5.0 / 8.96   4.7 / 5.61   6.0 / 8.69
16 x 1             Type A, main window  100.0 / 0.00  76.7 / 0.11  0.3 / 0.00   0.0 / 0.00   0.0 / 0.00   3.7 / 9.45
16 x 1             Type B, main window  100.0 / 0.00  80.0 / 0.00  0.0 / 0.00   0.3 / 0.00   0.0 / 0.00   0.0 / 0.26
16 x 1             Type A, combined     99.3 / 0.00   95.7 / 0.00  98.7 / 0.00  55.3 / 5.58  5.3 / 10.29  6.3 / 13.45
16 x 1             Type B, combined     94.0 / 0.00   91.0 / 0.25  93.0 / 0.25  86.3 / 0.25  94.3 / 0.00  31.7 / 4.35
16 x 2             Type A, combined     99.7 / 0.11   95.3 / 0.00  99.0 / 0.10  62.3 / 6.89  4.0 / 10.86  8.3 / 14.59
16 x 2             Type B, combined     96.3 / 0.26   92.0 / 0.24  96.0 / 0.00  89.3 / 0.00  96.7 / 0.00  41.7 / 5.28
4 x 1              Unrestricted         91.3 / 0.08   61.7 / 3.22  4.3 / 5.27   3.3 / 6.31   7.3 / 5.16   5.3 / 5.78
4 x 1              Type A, combined     85.3 / 0.00   80.3 / 0.21  83.3 / 0.00  38.0 / 4.33  6.3 / 8.62   4.0 / 10.71
4 x 1              Type B, combined     74.0 / 0.00   71.3 / 0.00  79.7 / 0.00  68.7 / 0.26  75.0 / 0.25  27.7 / 3.72
=================  ===================  ============  ===========  ===========  ===========  ===========  ===========

Type A with combining keeps the user up to 1.25 spacings and type B up to 2.25,
with no timing error above one sample inside those ranges. Without combining
the restricted sets lose the user from 0.75 spacing on, like the unrestricted
set. The price is the one of ``doc/interface.rst`` section 10. Summing 3 or 5
bins admits their noise, so at zero offset a user at 4 streams and one symbol
is found in 85% (type A) and 74% (type B) of occasions against 91% with the
unrestricted set. ``make doppler`` prints the full tables, also for 4 streams
at 2 and 4 symbols and with a rank-one interferer 20 dB above the noise. The
run took 759 s on 3 jobs, and 554 s for 5 kHz.

The occasions with the interferer take their LOAD per stream and symbol count
by the following rule. Of the list 64, 16 and 4, the heaviest LOAD is taken
whose false-alarm rate per zone on 200 interferer-only occasions, at the
THRESHOLD of the table above, is at most 0.1% in every set, the rate for which
the table was set. Where no LOAD of the list meets it, the lightest is taken.
Heavier loading follows the estimated covariance less, so it is preferred
whenever it suffices. The rates in percent per zone, lowest to highest over the
five rows of the THRESHOLD table, are given in the following table.

====  ============  ============  ============  ============  ============
LOAD  16 x 1        16 x 2        4 x 1         4 x 2         4 x 4
====  ============  ============  ============  ============  ============
64    1.17 to 2.25  1.09 to 1.69  0.95 to 1.19  0.65 to 1.22  0.60 to 1.00
16    0.10 to 0.18  0.10 to 0.20  0.09 to 0.21  0.07 to 0.19  0.07 to 0.17
4     0.07 to 0.13  0.08 to 0.15  0.05 to 0.15  0.07 to 0.12  0.05 to 0.11
====  ============  ============  ============  ============  ============

No LOAD of the list keeps every set at or below 0.1%, so the rule takes LOAD 4
for every shape. It keeps every set at or below 0.15%, against 0.60% to 2.25%
at LOAD 64. The detection and false-alarm rates in percent with the interferer
at LOAD 4 are given in the following table.

=================  ================  ============  ===========  ===========  ===========  ===========  ===========
Streams x symbols  Set               0             0.5          1            1.5          2            2.5
=================  ================  ============  ===========  ===========  ===========  ===========  ===========
16 x 1             Unrestricted      100.0 / 0.12  73.0 / 4.29  7.0 / 5.35   6.0 / 8.47   2.0 / 5.65   7.0 / 8.29
16 x 1             Type A, combined  96.0 / 0.00   98.0 / 0.00  96.0 / 0.64  54.0 / 4.02  6.0 / 10.70  7.0 / 11.50
16 x 1             Type B, combined  95.0 / 0.00   81.0 / 0.00  92.0 / 0.00  82.0 / 0.00  94.0 / 0.00  20.0 / 1.39
16 x 2             Type A, combined  98.0 / 0.00   96.0 / 0.31  98.0 / 0.31  50.0 / 5.25  4.0 / 9.23   4.0 / 14.70
16 x 2             Type B, combined  94.0 / 0.00   90.0 / 0.00  91.0 / 0.00  79.0 / 0.00  92.0 / 0.00  35.0 / 7.35
4 x 1              Unrestricted      86.0 / 0.00   42.0 / 2.71  2.0 / 4.88   5.0 / 3.12   4.0 / 4.53   1.0 / 4.35
4 x 1              Type A, combined  66.0 / 0.31   61.0 / 0.31  68.0 / 0.00  26.0 / 1.61  5.0 / 7.67   3.0 / 7.69
4 x 1              Type B, combined  50.0 / 0.00   62.0 / 0.00  49.0 / 0.00  49.0 / 0.00  53.0 / 0.00  18.0 / 2.24
=================  ================  ============  ===========  ===========  ===========  ===========  ===========

Each set keeps the user up to the same offsets as without interferer. At 4
streams, one symbol and zero offset the user is found in 66% (type A), 50%
(type B) and 86% (unrestricted) of occasions, against 85%, 74% and 91% without
interferer. The interferer part was run alone with 100 occasions per cell
instead of 300, by the following command, which takes the THRESHOLD table above
from the case file.

.. code-block:: text

   python3 -m dv.stim.doppler_study --interferer-only --table-from-case \
       --trials 100 --skip-plan-check

The run took 1,002 s on 3 jobs on a machine shared with other work. The whole
``make doppler``, which also runs the LOAD rule, was not run again.

5.3 Beam Domain Against Interference
------------------------------------

``make beam`` (``dv/stim/beam_study.py``, parameters in
``dv/tests/cases/beam_study.json``) studies the beam-domain front end. An 8 x 8
array of 64 ports at half-wavelength spacing is reduced to a grid of 4 x 4
orthogonal DFT beams around broadside, of unit norm per beam in Q1.15, as the
host would write them. Three receivers are compared on the same port samples:
the 16 beams with IRC, as the block forms them, the 16 ports of a 4 x 4 corner
sub-array as direct streams with IRC, and IRC over all 64 ports, which the
block does not offer and which serves as the bound. The 16 beams with the IRC
bypass are shown beside them.

Every occasion is LRA 139 with 4 symbols, NCOH 1 and one root of 8 shifts at
NCS 13, quantized to 16-bit block floating point, with one user without fading
at -22 dB per subcarrier and port and at most one Gaussian interferer. The user
lies anywhere inside the box of the beam grid, or one to two beam spacings
beyond the outermost beam. The interferer lies at a beam direction, midway
between two neighbouring beams, or outside every beam, at its level above the
user per port, and it is rank one unless an angular spread over 8 rays is
given. A user counts as detected only within two samples of its delay, and the
false-alarm rate is per zone over the other seven zones of the root.

THRESHOLD was chosen per receiver and LOAD as the smallest Q8.8 value with at
most 0.1% of the zones of 1,500 interferer-free occasions (12,000 zones) above
it. LOAD was chosen per receiver from 16, 64, 256 and 1,024 as the value with
the highest detection averaged over the cells with the user inside the grid,
each at its own THRESHOLD. The values are given in the following table with
that average.

===============================  ========================  ========================  ================  ================
Receiver                         LOAD 16                   LOAD 64                   LOAD 256          LOAD 1024
===============================  ========================  ========================  ================  ================
16 beams of 64 ports, IRC        406 (1.59), 99.0, chosen  406 (1.59), 98.5          406 (1.59), 97.7  406 (1.59), 96.9
16 ports (4 x 4 sub-array), IRC  408 (1.59), 70.9, chosen  408 (1.59), 69.4          408 (1.59), 66.9  407 (1.59), 65.3
64 ports, IRC (bound)            322 (1.26), 98.8          322 (1.26), 98.9, chosen  322 (1.26), 98.5  321 (1.25), 94.2
===============================  ========================  ========================  ================  ================

The beams with the IRC bypass take THRESHOLD 414 (1.62). The detection and
false-alarm rates in percent, over 400 occasions per row, are given in the
following table with the level of the interferer in dB above the user.

==================  ====================================  =====  =======================  ==============================  ==============================  ====================
User                Interferer                            Level  16 beams, IRC (LOAD 16)  4 x 4 sub-array, IRC (LOAD 16)  64 ports, IRC, bound (LOAD 64)  16 beams, IRC bypass
==================  ====================================  =====  =======================  ==============================  ==============================  ====================
inside the grid     none                                         100.0 / 0.50             77.5 / 0.29                     100.0 / 0.39                    100.0 / 0.57
inside the grid     at a beam                             0      100.0 / 0.50             79.2 / 0.14                     99.8 / 0.36                     100.0 / 0.43
inside the grid     at a beam                             10     99.0 / 0.39              68.2 / 0.07                     98.2 / 0.25                     99.8 / 4.14
inside the grid     at a beam                             20     97.0 / 0.50              56.5 / 0.29                     95.8 / 0.39                     59.5 / 81.18
inside the grid     at a beam                             30     96.5 / 0.82              62.5 / 0.43                     95.0 / 0.75                     33.2 / 93.36
inside the grid     between beams                         0      99.8 / 0.54              76.8 / 0.29                     100.0 / 0.32                    99.8 / 0.50
inside the grid     between beams                         10     100.0 / 0.75             71.8 / 0.07                     98.8 / 0.36                     100.0 / 3.50
inside the grid     between beams                         20     98.5 / 0.50              58.5 / 0.18                     97.5 / 0.39                     57.5 / 78.25
inside the grid     between beams                         30     97.0 / 0.57              58.2 / 0.29                     95.8 / 0.32                     28.2 / 93.54
inside the grid     outside every beam                    0      99.8 / 0.43              83.2 / 0.21                     100.0 / 0.36                    99.8 / 0.43
inside the grid     outside every beam                    10     100.0 / 0.46             80.5 / 0.18                     99.5 / 0.39                     100.0 / 0.54
inside the grid     outside every beam                    20     100.0 / 0.68             75.5 / 0.25                     100.0 / 0.50                    100.0 / 1.57
inside the grid     outside every beam                    30     99.8 / 0.54              72.8 / 0.29                     100.0 / 0.61                    81.2 / 51.79
inside the grid     outside every beam                    40     99.2 / 0.43              75.0 / 0.14                     100.0 / 0.46                    43.0 / 78.82
inside the grid     outside every beam                    50     99.2 / 0.46              72.8 / 0.68                     100.0 / 7.61                    32.5 / 89.43
inside the grid     outside every beam, 10 degree spread  30     99.5 / 0.50              74.5 / 0.32                     100.0 / 0.43                    74.0 / 60.29
inside the grid     outside every beam, 10 degree spread  50     96.8 / 0.36              70.2 / 0.64                     100.0 / 7.11                    28.2 / 93.54
inside the grid     at a beam, 10 degree spread           30     99.5 / 0.29              62.8 / 0.11                     99.2 / 0.18                     30.2 / 92.43
outside every beam  none                                         2.5 / 0.00               82.0 / 0.18                     100.0 / 0.39                    2.5 / 0.00
outside every beam  at a beam                             20     1.5 / 0.11               77.8 / 0.21                     100.0 / 0.54                    25.2 / 81.68
outside every beam  outside every beam                    20     1.0 / 0.11               67.8 / 0.18                     97.5 / 0.36                     1.0 / 1.36
==================  ====================================  =====  =======================  ==============================  ==============================  ====================

The figures bear on the limits of ``doc/interface.rst`` section 11 as follows.

- A user outside every beam is lost. The beams find it in 1% to 2.5% of
  occasions, where the sub-array finds it in 68% to 82% and IRC over all ports
  in 97.5% to 100%.
- An interferer outside every beam is attenuated by the sidelobes, which alone
  (IRC bypass) keep the user up to 20 dB and lose it from 30 dB on. It is not
  left to the sidelobes, however. The whitening of the beams rejects it up to
  50 dB, rank one or spread over 10 degrees, with 96.8% or more detection and
  below 0.7% false alarms, because its residue in the beams still spans few
  directions. Section 11 of the specification states this limit in that form. A
  rank-one interferer stays rank one in the beams, and only an interferer whose
  residue spans more directions than the beams can remove is left to the
  sidelobes.
- Inside the grid, at a beam or between beams, the beams with IRC match the
  bound within 1.5 points at every level, and lie slightly above it at 20 and
  30 dB. The 16 DFT beams span the sector with the resolution of the whole
  aperture, and the bound estimates a 64 x 64 covariance from 556 vectors.
- The 4 x 4 sub-array has 6 dB less array gain, so it finds the user in 78% of
  occasions without interferer and in 56% to 63% under an interferer of 20 to
  30 dB inside the grid.
- The false alarms of 0.1% to 0.8% per zone with a user present, against 0.1%
  on interferer-free noise, come from the user's correlation sidelobes in the
  other zones of its root. At 50 dB IRC over all ports at LOAD 64 reaches 7% of
  false alarms.

The run of 9,900 occasions took 333 s on 3 jobs on the shared machine.

6 Synthesis
===========

All synthesis is for ASAP7 and is timed before placement at WC and BC. The runs
of whole builds and of single units are given in the following table.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Synthesis of the large build unit by unit, ASAP7, before placement,
       RTL of commit 2cc4487 (the current logic), linked under
       ``lnt_prach_top``. ``lnt_det``, ``lnt_desc_q`` and ``lnt_ingress`` were
       synthesized on that RTL, ``lnt_seq`` and the other units on commit
       84f9362, whose RTL of them differs only in whitespace
     - no negative setup slack
     - 2,433,258 cells, 425,025.7 um2, 172 macros, 227,166 flip-flops. Worst
       setup +312.7 ps at WC (``paddr_i`` to the read data registers of
       ``lnt_regs``) and +643.0 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC
       on 288 macro data pins (left to the layout repair). Slowest path
       between units +464.3 ps at WC (``lnt_regs`` to the weight memory of
       ``lnt_beam``), then +514.9 ps from ``lnt_det`` to ``lnt_seq``
     - ``make synth-unit-large-lnt_prach_top`` after ``make
       synth-net-large-<unit>`` of every unit (2 to 4 at a time beside
       layouts; link 88 s and 5.7 GB, timing 346 s and 10.3 GB)
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       2cc4487 (the current logic), the netlist of ``make gls`` and ``make
       budget``
     - no negative setup slack
     - 896,902 cells, 152,578.4 um2, 80 macros, 79,383 flip-flops. Worst setup
       +231.8 ps at WC (``penable_i`` to the read data register of
       ``lnt_regs``) and +606.1 ps at BC, hold +47.7 ps at WC and -2.0 ps at
       BC on 72 macro data pins (left to the layout repair)
     - ``make synth-small`` (2,277 s beside layouts and tests, 2.4 GB)
   * - Synthesis of the large build unit by unit, ASAP7, before placement,
       RTL of commit 9bf1a00 (before the repairs after commit e2e41ee), every unit
       synthesized again and linked under ``lnt_prach_top``
     - no negative setup slack
     - 2,431,126 cells, 424,890.0 um2, 172 macros, 227,092 flip-flops. Worst
       setup +312.7 ps at WC (``paddr_i`` to the read data registers of
       ``lnt_regs``) and +643.0 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC
       on 288 macro data pins (left to the layout repair). Slowest path
       between units +464.3 ps at WC (``lnt_regs`` to the weight memory of
       ``lnt_beam``)
     - ``make synth-large`` (units 2 at a time beside layouts, 64 min; link
       89 s and 5.7 GB, timing 298 s and 10.3 GB)
   * - Units of the large build changed by the repairs of section 3.3, each
       linked with its blocks and timed from register to register, in the
       same run
     - no negative setup slack
     - setup at WC / BC: ``lnt_det`` +862.1 / +1,632.1 ps (138,777 cells,
       20,552 flip-flops), ``lnt_seq`` +1,291.4 / +1,843.1 ps (17,336
       cells), ``lnt_desc_q`` +1,338.8 / +1,872.2 ps (36,526 cells),
       ``lnt_rpt`` +1,146.0 / +1,793.9 ps (21,673 cells), ``lnt_ingress``
       +1,443.0 / +1,920.7 ps (18,713 cells). Hold positive at both corners,
       at least +7.8 ps at BC
     - ``make synth-unit-large-<unit>``
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       9456de5 (before the held-entry allocation, the drain context and the
       plan store repair)
     - no negative setup slack
     - 895,679 cells, 152,533.0 um2, 80 macros, 79,361 flip-flops. Worst setup
       +231.8 ps at WC (``penable_i`` to the read data register of
       ``lnt_regs``) and +606.1 ps at BC, hold +47.7 ps at WC and -2.0 ps at
       BC on 72 macro data pins (left to the layout repair). The RTL of commit
       256dc26, before the two repairs of entry reuse, gave 896,758 cells and
       the same slacks
     - ``make synth-small`` (2,678 s with 2 cores beside CI, layouts and
       proofs, 2.4 GB)
   * - Units of the large build on the RTL of commit 9456de5, each linked
       with its blocks and timed from register to register
     - no negative setup slack
     - every unit passes. Setup at WC / BC: ``lnt_desc_q`` +1,311.3 /
       +1,862.2 ps (36,859 cells), ``lnt_seq`` +1,224.4 / +1,809.7 ps
       (17,965 cells), ``lnt_ingress`` +1,428.0 / +1,912.1 ps (18,109
       cells), hold at least +20.2 ps at BC. The other units were run on
       commit 256dc26, whose RTL of them is the same
     - ``make synth-unit-large-<unit>``
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       6d376e3 (before the repairs after commit e2e41ee), the netlist of ``make gls``
     - no negative setup slack
     - 896,807 cells, 152,585.8 um2, 80 macros, 79,309 flip-flops. Worst setup
       +231.8 ps at WC (``penable_i`` to the read data register of
       ``lnt_regs``) and +606.1 ps at BC, hold +47.7 ps at WC and -2.0 ps at
       BC on 72 macro data pins (left to the layout repair)
     - ``make synth-small`` (2,468 s with 2 cores beside layouts, 2.4 GB)
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       bd1a18d (the repairs of section 3.3), the netlist of ``make budget``
     - no negative setup slack
     - 896,726 cells, 152,580.3 um2, 80 macros, 79,302 flip-flops. Worst setup
       +231.8 ps at WC (``penable_i`` to the read data register of
       ``lnt_regs``) and +606.1 ps at BC, hold +47.7 ps at WC and -2.0 ps at
       BC on 72 macro data pins (left to the layout repair)
     - ``make synth-small`` (2,652 s with 4 cores beside two layouts and
       tests, 2.4 GB)
   * - Synthesis of the small build, ASAP7, before placement, release RTL
       (commit e8509e6, whose RTL is that of ccad265)
     - no negative setup slack
     - 895,340 cells, 152,330.1 um2, 80 macros, 78,936 flip-flops. Worst setup
       +249.1 ps at WC (``penable_i`` and ``paddr_i`` to the read data register
       of ``lnt_regs``) and +611.1 ps at BC, hold +47.7 ps at WC and -2.0 ps at
       BC on 72 macro data pins (left to the layout repair)
     - ``make synth-small`` (3,046 s with 3 cores beside other jobs, 2.4 GB)
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       26247f8 (cell contexts with the registered detector flush and the
       one-hot read path of the register file), the netlist of ``make gls``
     - no negative setup slack
     - 892,994 cells, 152,010.5 um2, 80 macros, 78,936 flip-flops. Worst setup
       +249.1 ps at WC (``penable_i`` and ``paddr_i`` to the read data register
       of ``lnt_regs``) and +611.1 ps at BC, hold +47.7 ps at WC and -2.0 ps at
       BC on 72 macro data pins (left to the layout repair). The release RTL
       differs from it in two lines: the weight lock view of ``lnt_desc_q``
       masks the entry committed in the cycle, and a first beat with TLAST
       closes its packet in ``lnt_ingress``
     - ``make synth-small`` (2,389 s with 4 cores beside other jobs, 2.4 GB)
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       f3c227c (the first release with the cell contexts)
     - no negative setup slack
     - Miss. 894,197 cells, 152,082.1 um2, 80 macros, 78,886 flip-flops. Worst
       setup -438.9 ps at WC on 634 endpoints, from the head of the detector's
       report order through the abort decision of the sequencer to the scan
       state of the detector and the free list of the descriptor pool, and
       +448.8 ps at BC. The abort target is now found from registered state,
       with the report start of the cycle only choosing between the oldest
       and the second oldest candidate, and the detector acts on a registered
       flush one cycle later. A run of that change alone left only the read
       path of the register file failing (-90.7 ps at WC), and a run of the
       new read path alone gave +241.6 ps into ``lnt_regs``
     - ``make synth-small`` (5,648 s beside eight other jobs, 2.4 GB)
   * - Units of the large build changed by the cell contexts, each linked with
       its blocks and timed from register to register, ASAP7, before
       placement, release RTL (``lnt_det``, ``lnt_regs`` and ``lnt_rpt`` on
       commit 26247f8, unchanged since)
     - no negative setup slack
     - setup at WC / BC: ``lnt_det`` +757.7 / +1,593.2 ps (138,171 cells,
       20,545 flip-flops), ``lnt_seq`` +1,285.2 / +1,843.4 ps (17,074 cells),
       ``lnt_desc_q`` +1,263.7 / +1,839.1 ps (37,176 cells), ``lnt_rpt``
       +1,107.0 / +1,770.1 ps (21,454 cells), ``lnt_ingress`` +1,157.7 /
       +1,778.5 ps, ``lnt_occ_buf`` +1,878.1 / +2,081.0 ps (64,597 cells, 64
       macros), ``lnt_regs`` +1,595.4 / +1,994.2 ps. Hold positive at both
       corners, at least +7.8 ps at BC. ``lnt_seq`` and ``lnt_occ_buf`` ran
       after the port budgets were generated again (commit 3a21253)
     - ``make synth-unit-large-<unit>``
   * - Synthesis of the large build unit by unit, ASAP7, before placement,
       release RTL (commit 3a21253), every unit netlist linked under
       ``lnt_prach_top``
     - no negative setup slack
     - 2,428,525 cells, 424,469.9 um2, 172 macros, 226,722 flip-flops. Worst
       setup +312.7 ps at WC (``paddr_i`` to the read data registers of
       ``lnt_regs``) and +643.0 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC
       on 288 macro data pins (left to the layout repair). The unit netlists of
       commit f3c227c were kept for the units that did not change after it
     - ``make synth-unit-large-lnt_prach_top`` after ``make
       synth-unit-large-<unit>`` of the changed units (link 110 s and 5.7 GB,
       timing 425 s and 10.3 GB)
   * - Synthesis of the large build unit by unit, ASAP7, before placement, RTL
       of commit f3c227c, every unit netlist linked under ``lnt_prach_top``
     - no negative setup slack
     - Miss. 2,428,646 cells, 424,389.6 um2, 172 macros, 226,683 flip-flops.
       Worst setup -389.3 ps at WC on 299 endpoints (the abort path of the
       small build) and +599.1 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC
       on 288 macro data pins. The units ``lnt_seq`` and ``lnt_occ_buf`` gave
       no unit figure, because their port budgets in ``syn/budget`` were those
       of the RTL before the contexts and the timer stopped on them
     - ``make synth-large`` (3 units at a time beside other jobs, link 83 s
       and 5.7 GB, timing 310 s and 10.3 GB)
   * - Synthesis of the small build, ASAP7, before placement, RTL with the
       cell contexts, the per-bank kill of the detector and an abort target
       of the sequencer found from registered state (commit 4075dad)
     - no negative setup slack
     - Miss. 896,439 cells, 152,324.7 um2, 80 macros, 78,886 flip-flops.
       Worst setup -90.7 ps at WC on 99 endpoints (``paddr_i`` to the read
       data register of ``lnt_regs``, whose read multiplexer now spans the
       global page and four context pages) and +448.8 ps at BC, hold +47.7 ps
       at WC and -2.0 ps at BC on 72 macro data pins (left to the layout
       repair). The next worst paths, -77.8 ps, run from the queue entries
       through the sequencer's abort target to the detector's scan engines.
       The registered abort target failed the coverage build of ``seq_small``
       (an occasion of context 0 aborted after a reset of context 1), and mutant
       row m100, drawn on the abort line of the detector, survived every test
       tried with the per-bank kill (``det_flush``, ``det_rs_flush``,
       ``det_rs_flush_late``, ``det_small_rs_flush``, ``top_rs_abort_small``,
       ``top_rs_abort_sweep_small``). Both changes were taken out again, so
       the RTL of this release has the sequencer and detector of commit
       b6895c1 with its functional fixes and was not synthesized
     - ``make synth-small`` (1,640 s of synthesis beside other jobs, 2.4 GB)
   * - Synthesis of the small build, ASAP7, before placement, first RTL with
       the cell contexts (commit b6895c1)
     - no negative setup slack
     - Miss. 893,547 cells, 152,033.4 um2, 80 macros, 78,774 flip-flops.
       Worst setup -455.8 ps at WC on 648 endpoints, from the detector's
       report start through the sequencer's abort decision and the detector
       flush to the restricted-set scan and to the free list of the
       descriptor pool. The abort target is now found from registered state
       and each profile bank compares the flush entry with its own slot
     - ``make synth-small`` (1,846 s of synthesis beside other jobs, 2.4 GB)
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       fef560d (the last RTL before the contexts)
     - no negative setup slack
     - 846,160 cells, 139,462.3 um2, 58 macros, 72,264 flip-flops. Worst setup
       +344.1 ps at WC (``s_axis_tvalid_i`` to the owner registers of the
       ingress queue) and +658.2 ps at BC, hold +47.7 ps at WC and -2.0 ps at
       BC on 72 macro data pins (left to the layout repair)
     - ``make synth-small`` (84 min of synthesis beside a layout and the large
       build, 2.3 GB)
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       4f36141 (restricted sets, blocks of ``lnt_det`` and ``lnt_corr``, lane
       controls of ``lnt_white`` registered)
     - no negative setup slack
     - 764,447 cells, 128,899.0 um2, 56 macros, 67,177 flip-flops. Worst setup
       +422.2 ps at WC (``paddr_i`` to the read data register) and +697.6 ps at
       BC, hold +47.7 ps at WC and -2.0 ps at BC on 72 macro data pins (left to
       the layout repair)
     - ``make synth-small`` (97 min of synthesis and 100 min in all beside
       other jobs, 2.1 GB in synthesis and 3.5 GB in timing)
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       5b39b32 (restricted sets, before the split of ``lnt_det`` and
       ``lnt_corr`` into blocks)
     - no negative setup slack
     - 760,720 cells, 128,552.8 um2, 56 macros, 66,822 flip-flops. Worst setup
       +422.2 ps at WC (``paddr_i`` to the read data register) and +697.6 ps at
       BC, hold +47.7 ps at WC and -2.0 ps at BC on 72 macro data pins (left to
       the layout repair)
     - ``make synth-small`` (47 min on a shared machine, 2.1 GB)
   * - Synthesis of the small build, ASAP7, before placement, RTL of commit
       73296dc (preamble-free source, without the restricted sets)
     - no negative setup slack
     - 701,305 cells, 120,386.6 um2, 56 macros, 58,333 flip-flops. Worst setup
       +395.6 ps at WC (``paddr_i`` to the read data register) and +678.9 ps at
       BC, hold +47.3 ps at WC and -2.3 ps at BC on 183 macro data pins (left
       to the layout repair)
     - ``make synth-small`` (69 min on a shared machine, 1.9 GB)
   * - Units changed by the preamble-free source, small build, each linked with
       its blocks and timed from register to register, ASAP7, before placement,
       RTL of commit 6e48edc
     - no negative setup slack
     - setup at WC: ``lnt_cov`` +458.7 ps (28,488 cells), ``lnt_det`` +1,009.8
       ps (71,777 cells), ``lnt_ingress`` +1,375.7 ps, ``lnt_desc_q`` +1,468.1
       ps, ``lnt_regs`` +1,687.8 ps. Hold positive at both corners except -2.3
       ps at BC on macro data pins of ``lnt_det``, as in the whole small build
     - ``make synth-unit-small-<unit>`` (each under 4 min, under 600 MB)
   * - Units changed by the restricted sets, each linked with its blocks and
       timed from register to register, ASAP7, before placement
     - no negative setup slack
     - setup at WC / BC, RTL of commit e80dfe8: large build ``lnt_det`` +761.1
       / +1,582.7 ps (137,905 cells, with the restricted scan), ``lnt_corr``
       +763.1 / +1,589.8 ps (99,308 cells, with the shift planner),
       ``lnt_desc_q`` +1,534.1 / +1,930.9 ps, ``lnt_regs`` +1,599.3 / +2,011.1
       ps; small build ``lnt_det`` +705.4 ps (124,304 cells, worst inside the
       restricted scan) and ``lnt_corr`` +853.6 ps. Hold positive at both
       corners, at least +7.8 ps at BC
     - ``make synth-unit-<build>-<unit>``
   * - Synthesis of the large build unit by unit, ASAP7, before placement, RTL
       of commit fef560d (the final RTL, with the beam front end), every unit
       netlist linked under ``lnt_prach_top``
     - no negative setup slack
     - 2,372,037 cells, 405,794.5 um2, 132 macros, 218,905 flip-flops. Worst
       setup +402.8 ps at WC (``paddr_i`` to the read data register) and +684.2
       ps at BC, hold +47.7 ps at WC and -2.0 ps at BC on 288 macro data pins
       (left to the layout repair). Worst unit from register to register
       ``lnt_cov`` +423.5 ps at WC
     - ``make synth-large`` (unit synthesis 186 min summed, 2 or 3 at a time
       beside a layout and the small build, 1 h 50 min of wall time, at most
       733 MB each, link 110 s and 5.6 GB, timing 337 s and 10.1 GB)
   * - ``lnt_white`` of the large build linked with its lanes and output block
       and timed from register to register, ASAP7, before placement, RTL of
       commit 4f36141 (accumulator controls registered in the lane)
     - no negative setup slack
     - 1,026,809 cells, 134,784.0 um2, 122,650 flip-flops. Worst setup +568.6
       ps at WC (the L x X products of a lane) and +1,489.4 ps at BC, hold
       +71.5 ps at WC and +32.6 ps at BC
     - ``make synth-unit-large-lnt_white`` (unit synthesis 93 min summed, 3 at
       a time beside a whole synthesis and other jobs, at most 704 MB each,
       link 98 s and 2.5 GB, timing 286 s and 4.4 GB)
   * - ``lnt_white_lane`` of the small build alone under the flat port budget
       of 40% of the period, ASAP7, before placement, RTL of commit 4f36141
     - no negative setup slack
     - 32,827 cells, 4,093.6 um2, 1,952 flip-flops. Worst setup +546.3 ps at WC
       (``z_vector_i`` to the input read register) and +753.9 ps at BC, hold
       +72.5 ps at WC and +34.9 ps at BC
     - ``make pnr-synth-lnt_white_lane`` (417 s, 356 MB)
   * - Synthesis of the large build unit by unit, ASAP7, before placement, RTL
       of commit 006c55b (restricted sets, before the registered lane controls
       of ``lnt_white`` and the beam front end), every unit netlist linked
       under ``lnt_prach_top``
     - no negative setup slack
     - 2,074,910 cells, 367,487.2 um2, 124 macros, 203,473 flip-flops. Worst
       setup +41.0 ps at WC (``op_acc`` of ``lnt_white`` to the accumulators of
       its 16 lanes) and +681.4 ps at BC, hold +47.7 ps at WC and -2.0 ps at BC
       on 288 macro data pins
     - ``make synth-large`` (unit synthesis 315 min summed, 3 at a time beside
       eight other jobs, 2 h 26 min of wall time, at most 738 MB each, link 123
       s and 4.9 GB, timing 556 s and 8.8 GB)
   * - Units of the beam front end, each linked with its blocks and timed from
       register to register, ASAP7, before placement
     - no negative setup slack
     - setup at WC / BC: ``lnt_beam`` large +719.3 / +1,573.3 ps (272,680
       cells, 13,977 flip-flops, 8 macros, RTL of commit fef560d), small +719.3
       / +1,573.3 ps (68,306 cells, RTL of commit fef560d), and +783.9 /
       +1,607.1 ps (67,699 cells) on the RTL before the sample operands moved
       into the lanes; ``lnt_ingress`` large +1,428.2 / +1,915.3 ps (15,397 cells),
       small +1,473.2 / +1,934.2 ps; ``lnt_occ_buf`` large +1,871.9 / +2,081.0
       ps (64,836 cells, 64 macros), small +1,878.8 / +2,081.0 ps; ``lnt_regs``
       small +1,606.7 / +1,999.9 ps; ``lnt_desc_q`` small +1,474.0 / +1,907.8
       ps. Hold positive at both corners, at least +2.8 ps at BC
       (``lnt_beam``). The large figures of ``lnt_ingress`` and ``lnt_occ_buf``
       are those of ``make synth-large`` on the RTL of commit fef560d, and
       equal to those of commit 6139e00
     - ``make synth-unit-<build>-<unit>``
   * - ``lnt_beam_lane`` of the small build alone under the flat port budget of
       40% of the period, ASAP7, before placement, RTL of commit fef560d
       (accumulation rounded half to even)
     - no negative setup slack
     - 31,384 cells, 3,922.5 um2, 1,566 flip-flops. Worst setup +661.8 ps at WC
       (``issue_high_i`` to ``weight_sum_q``) and +808.3 ps at BC, hold +67.2
       ps at WC and +30.8 ps at BC. From register to register at WC the product
       rounding keeps +801.6 ps, the alignment +1,310.1 ps and the fit rounding
       +1,262.5 ps. With half-up rounding the lane had 30,428 cells, 3,820.8
       um2 and +642.5 ps at WC, and before the sample operands were registered
       in the lane -474.9 ps at WC on 172 endpoints, from ``sample_re_i``
       through the multipliers to ``term_sum_q``
     - ``make pnr-synth-lnt_beam_lane`` (255 s, 425 MB)

``make synth-large`` synthesizes each unit of the large build flat on its own,
at the parameters of its instance, and the top level with the units as black
boxes, then links every netlist under ``lnt_prach_top`` for one timing run at
WC and BC. The largest units are split into the blocks they instantiate:
``lnt_white`` into its lanes (one netlist for all 16) and ``lnt_white_out``,
``lnt_cov`` into its lanes, ``lnt_det`` into ``lnt_det_acc`` and
``lnt_det_scan``, ``lnt_corr`` into ``lnt_zc``, and ``lnt_ifft`` into its eight
stages, each synthesized at its own ``Stage`` value. Each unit is also linked
with its blocks and timed alone from register to register, with its port delays
removed.

The units are listed in the following table, on the RTL of commit 73296dc,
which has the preamble-free source and not the restricted sets. Slack is in
picoseconds before placement, the hold column is the worst at WC inside the
unit, and the run time is the sum of the synthesis runs of the unit on a shared
machine.

==================================  =========  ===============  ==========  ======  ===================  =======  ===========================
Unit                                Cells      Cell area (um2)  Flip-flops  Macros  Setup WC / BC        Hold WC  Synthesis time, peak memory
==================================  =========  ===============  ==========  ======  ===================  =======  ===========================
``lnt_white`` (lane, output block)  1,022,262  134,346.7        122,467     0       +41.0 / +1,279.3     +71.5    15 min, 709 MB
``lnt_ifft`` (8 stages)             391,113    54,629.8         17,453      36      +509.7 / +1,442.6    +47.7    35 min, 458 MB
``lnt_comb``                        156,082    18,859.7         13,051      0       +1,153.7 / +1,778.2  +89.3    32 min, 733 MB
``lnt_corr`` (``lnt_zc``)           95,412     11,053.9         3,357       0       +759.5 / +1,591.3    +73.2    19 min, 364 MB
``lnt_det`` (accumulator, scan)     84,992     15,544.2         12,323      14      +1,009.8 / +1,648.1  +47.3    17 min, 280 MB
``lnt_cov`` (lane)                  83,623     10,584.2         7,280       0       +379.5 / +1,411.3    +71.5    5 min, 253 MB
``lnt_occ_buf``                     55,954     96,711.8         6,118       64      +1,865.1 / +2,073.1  +91.7    1 min, 254 MB
``lnt_chol``                        50,311     7,441.7          5,178       6       +621.3 / +1,520.9    +58.3    8 min, 285 MB
``lnt_desc_q``                      19,784     3,209.9          3,390       2       +1,477.5 / +1,906.7  +79.5    1 min, 188 MB
``lnt_seq``                         14,713     1,648.0          1,312       0       +1,574.6 / +1,980.9  +78.7    1 min, 171 MB
``lnt_ingress``                     8,179      1,111.6          1,120       0       +1,477.7 / +1,937.4  +77.7    48 s, 174 MB
``lnt_rpt``                         7,137      1,588.2          1,316       2       +1,202.3 / +1,816.5  +70.1    24 s, 168 MB
``lnt_regs``                        2,587      342.9            352         0       +1,605.9 / +2,015.0  +76.2    12 s, 163 MB
``lnt_pwr``                         1,601      258.1            363         0       +1,844.2 / +2,120.2  +86.5    12 s, 162 MB
==================================  =========  ===============  ==========  ======  ===================  =======  ===========================

The top-level glue took 140 s to synthesize. Linking a unit with its blocks
takes up to 2.4 GB (``lnt_white``) and its timing up to 4.4 GB. On that RTL the
worst path inside ``lnt_white`` ran from the accumulator shift of ``op_acc`` to
the accumulators of all 16 lanes. From commit 4f36141 the lane registers the
shift at its input and aligns each term in the stage before the accumulator,
and ``lnt_white`` linked with its blocks has +568.6 ps at WC and +1,489.4 ps at
BC (``make synth-unit-large-lnt_white``), with the L x X products of a lane as
its worst path.

7 Gate-Level Simulation
=======================

The netlist of ``make synth-small`` is simulated by the two targets of
``make gls``, with the results given in the following table.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Netlist of ``make synth-small`` started from unknown state in Icarus,
       control outputs after reset
     - every one known
     - all known from the second edge in reset and for 64 cycles after release,
       on the netlists of commits 73296dc, 5b39b32 (with the restricted sets),
       4f36141, bccb9e6 (with the beam front end), fef560d and 26247f8 (with
       the cell contexts), bd1a18d (the repairs of section 3.3), 6d376e3,
       256dc26, 9456de5 and 2cc4487 (the current logic)
     - ``make gls-reset`` (210 s and 9.3 GB on the netlist of commit 6d376e3,
       7 min and 7.2 GB earlier)
   * - ``top_smoke_small`` on the netlist of ``make synth-small``
     - passes
     - passes on the netlist of commit 73296dc, its report equal word for word
       to the model's, register reads and port assertions checked over 6,208
       cycles, and passes on the netlists of commits 5b39b32 (with the
       restricted sets), bccb9e6 (with the beam front end), fef560d and
       26247f8 (with the cell contexts, 6,228 cycles, report equal to the
       model's). For the netlist of commit 26247f8 the gate-level top was
       regenerated with the ``NUM_CONTEXTS`` parameter that the testbench now
       sets, and the unit libraries already built from the same netlist were
       reused. Passes on the netlists of commits bd1a18d, 6d376e3, 256dc26,
       9456de5 and 2cc4487 (the current logic), report equal to the model's. The job
       trace of the top-level testbench names signals inside the detector,
       which the netlist does not keep, so the netlist build leaves it out
       (``LNT_NETLIST``)
     - ``make gls-smoke`` (24 min 32 s and 2.3 GB with 2 jobs beside a
       layout and CI on the netlist of commit 6d376e3)

8 Layout
========

``make pnr`` lays out each unit of the small build alone through the stock
OpenROAD flow, from ``syn/config.mk`` and ``syn/constraint.sdc``, at 425 MHz
with minimum and maximum delays on every port. ``lnt_white``, ``lnt_ifft``,
``lnt_det``, ``lnt_corr`` and ``lnt_beam`` are past 40,000 cells alone and have
no smaller legal stream or lane count, so they are laid out as the blocks they
instantiate, with the parameters of their instance in the small build. These
are ``lnt_white_lane`` and ``lnt_white_out`` for ``lnt_white``, the last two
stages for ``lnt_ifft`` (``lnt_ifft_sdf`` is stage 7 with the twiddle
multiplier, ``lnt_ifft_sdf_even`` stage 6 without), ``lnt_det_acc``,
``lnt_det_thresh``, ``lnt_det_scan`` and ``lnt_det_rscan`` for ``lnt_det``,
``lnt_zc`` for ``lnt_corr``, and one MAC lane (``lnt_beam_lane``) and the
weight memory block (``lnt_beam_weights``) for ``lnt_beam``. The units and
blocks laid out with RAM macros (``lnt_desc_q``, ``lnt_occ_buf``, ``lnt_rpt``,
``lnt_beam_weights`` and stage 7 of ``lnt_ifft``) are repaired for hold to
20 ps, and so is stage 6, which is laid out from the same module and holds its
delay line in flip-flops. ``lnt_ingress`` and ``lnt_seq`` are placed at 16%
and 14% utilization, so that their port bits (4,851 and 4,954) fit on the die
edge.

``lnt_occ_buf``, ``lnt_desc_q``, ``lnt_ingress``, ``lnt_rpt``, ``lnt_seq``, the
output block of ``lnt_white``, the stages of ``lnt_ifft``, the scans of
``lnt_det`` and the weight memory block of ``lnt_beam`` have port paths that do not fit the flat budget of 40% of the
period. They take one input and output delay per port from the full-design
timing of ``make synth-small``, which ``make budget`` writes to ``syn/budget/``
(``doc/design.rst`` section 7.1). ``make pnr-synth-<unit>`` synthesizes a unit
alone and times it with its budget, without layout.

Against the target of no violations at 425 MHz at WC and BC, 8 of the 10 units
laid out whole pass (``lnt_pwr``, ``lnt_regs``, ``lnt_desc_q``,
``lnt_ingress``, ``lnt_rpt``, ``lnt_cov``, ``lnt_chol``, and ``lnt_seq`` with
its port budget). All 11 blocks laid out for larger units pass (``lnt_det_acc``,
``lnt_det_thresh``, ``lnt_zc``, ``lnt_beam_lane``, and with their port budgets
``lnt_white_lane``, ``lnt_white_out``, ``lnt_ifft_sdf``, ``lnt_ifft_sdf_even``,
``lnt_det_scan``, ``lnt_det_rscan`` and ``lnt_beam_weights``). ``lnt_comb``
and ``lnt_occ_buf`` are misses with their best figures after global routing,
detailed in section 11.2.

The runs that were made are given in the following table. Rows marked after
synthesis come from ``make pnr-synth-<unit>`` and the others from
``make pnr-<unit>``. Slack is in picoseconds, and the run times were taken on a
shared machine.

.. list-table::
   :header-rows: 1

   * - Unit or block
     - Cells
     - Cell area (um2)
     - Setup WC / BC
     - Hold WC / BC
     - Router violations, unrouted nets
     - Result
   * - ``lnt_pwr``
     - 2,594
     - 316.5
     - +514.4 / +742.7
     - +90.8 / +40.8
     - 0, 0
     - pass (17 min)
   * - ``lnt_regs``
     - 3,816
     - 420.9
     - +239.8 / +639.3
     - +77.1 / +35.8
     - 0, 0
     - pass (22 min, 3.0 GB)
   * - ``lnt_desc_q``
     - 26,002
     - 3,627.3
     - +106.5 / +443.2
     - +81.9 / +12.1
     - 0, 0
     - pass (1 h 58 min, 8.2 GB)
   * - ``lnt_ingress``
     - 10,379
     - 1,249.4
     - +184.1 / +590.3
     - +82.4 / +36.9
     - 0, 0
     - pass (1 h 13 min, 5.0 GB)
   * - ``lnt_rpt``
     - 8,655
     - 1,688.7
     - +358.8 / +661.8
     - +68.9 / +22.9
     - 0, 0
     - pass (29 min, 3.9 GB)
   * - ``lnt_det_acc`` (block of ``lnt_det``)
     - 17,531
     - 2,492.0
     - +181.6 / +607.5
     - +51.3 / +24.3
     - 0, 0
     - pass (37 min, 6.1 GB)
   * - ``lnt_det_thresh`` (block of ``lnt_det``)
     - 11,419
     - 1,557.9
     - +546.9 / +743.8
     - +57.8 / +24.6
     - 0, 0
     - pass (23 min, 4.3 GB)
   * - ``lnt_zc`` (block of ``lnt_corr``)
     - 15,849
     - 1,739.8
     - +494.4 / +712.7
     - +101.3 / +48.1
     - 0, 0
     - pass (1 h 11 min, 13.9 GB)
   * - ``lnt_beam_lane`` (block of ``lnt_beam``, RTL of commit fef560d)
     - 32,493
     - 3,995.4
     - +450.7 / +753.4
     - +67.1 / +30.4
     - 0, 0
     - pass (66 min beside unit synthesis and tests, 10.5 GB in detailed
       routing)
   * - ``lnt_beam_weights`` (block of ``lnt_beam``, port budget, RTL of commit
       fef560d)
     - 3,861
     - 989.1
     - +756.0 / +853.6
     - +80.2 / +19.0
     - 0, 0
     - pass (7 min, 3.7 GB). The first attempt under the flat budget missed
       setup, -554.3 ps at WC on ``req_i`` to ``load_grant_o``
   * - ``lnt_comb``
     - 41,043 after global routing
     - 5,091.7 after global routing
     - +14.8 after global routing
     - +41.8 after global routing
     -
     - not finished. The second attempt, with 3 router threads, ended in the
       third optimization pass of detailed routing (931 violations left, 11.6
       GB) when the process that ran it stopped. The first was stopped by the
       kernel at 12.1 GB with 8 threads
   * - ``lnt_cov`` (with the preamble-free source)
     - 30,629
     - 3,694.8
     - +130.6 / +540.1
     - +67.4 / +30.0
     - 0, 0
     - pass (RTL of commit 31d63ac, flat port budget; detailed routing resumed
       after a stop, 39 min for that part, 8.8 GB)
   * - ``lnt_chol`` (RTL of commit ac3a6a1)
     - 42,239
     - 5,307.1
     - +188.6 / +544.0
     - +39.3 / +13.1
     - 0, 0
     - pass (37 min on 4 cores beside simulations, 11.9 GB in detailed
       routing). Three earlier attempts were stopped before detailed routing
       finished, the last by the kernel at 10.5 GB beside other layouts
   * - ``lnt_seq`` (port budget, RTL of commit fef560d)
     - 20,573
     - 2,037.5
     - +317.7 / +661.3
     - +81.0 / +36.7
     - 0, 0
     - pass (25 min after synthesis, 9.4 GB in detailed routing). Its worst
       path, ``report_start_i`` to ``det_flush_tag_o``, is an input-to-output
       path of its port budget. It is floorplanned at 16% so that its 4,163
       port bits fit on the die edge, after the first attempt at 18% stopped in
       pin placement. On earlier RTL and budget it passed with +68.0 / +521.2
       ps of setup
   * - ``lnt_occ_buf`` (port budget)
     - 31,076 after global routing
     - 25,985.7 after global routing
     - +313.7 after global routing
     - +45.5 after global routing
     - 32 maximum-slew violations after global routing
     - miss after two attempts with its budget. The first stopped in clock tree
       synthesis at its buffer limit with -350 ps of hold at the macro pins,
       after which the minimum port delays keep the flat budget. The second
       passed clock tree synthesis and global routing, and its detailed routing
       was stopped by the kernel twice, at 11.4 GB and at 14.9 GB, beside other
       jobs. Under the flat budget an earlier layout stopped in clock tree
       synthesis at -377.2 ps of setup. On the RTL of commit fef560d with its
       new budget two more attempts stopped in detailed placement, in clock
       tree synthesis at 40% utilization (9 of 1,663 hold buffers at the macro
       write pins not placed) and after global placement at 30% (27 wire
       buffers not placed)
   * - ``lnt_white_lane`` (block of ``lnt_white``, port budget)
     - 33,410
     - 4,107.2
     - +82.6 / +879.4
     - +84.7 / +38.6
     - 0, 0
     - pass (about 1 h 40 min beside other layouts, up to 9 GB)
   * - ``lnt_white_lane`` (block of ``lnt_white``, flat budget, RTL of commit
       4f36141)
     - 32,827 after synthesis
     - 4,093.6 after synthesis
     - +546.3 / +753.9 after synthesis
     - +72.5 / +34.9 after synthesis
     -
     - not laid out with the flat budget
   * - ``lnt_white_out`` (block of ``lnt_white``, port budget, RTL of commit
       fef560d)
     - 24,952
     - 3,519.6
     - +443.5 / +931.6
     - +83.9 / +38.0
     - 0, 0
     - pass (25 min after synthesis, 10.0 GB in detailed routing). The first
       attempt, on the RTL of commit 73296dc, was still in detailed routing
       when its figures were last read, and no result of it was kept
   * - ``lnt_ifft_sdf`` (stage 7 of ``lnt_ifft``, port budget, 20 ps hold
       margin, commit ca84d48)
     - 29,092
     - 3,448.3
     - +383.8 / +992.9
     - +83.8 / +37.4
     - 0, 0
     - pass (46 min on 3 cores beside other jobs, 8.6 GB in detailed
       routing). Without the margin, on the RTL of commit fef560d, it passed
       with +390.3 / +994.9 ps of setup and +85.3 / +37.9 ps of hold
   * - ``lnt_ifft_sdf_even`` (stage 6 of ``lnt_ifft``, port budget, 20 ps
       hold margin, commit ca84d48)
     - 6,161
     - 736.0
     - +850.9 / +989.1
     - +100.9 / +46.1
     - 0, 0
     - pass (17 min on 3 cores beside other jobs, 2.7 GB)
   * - ``lnt_det_scan`` (block of ``lnt_det``, port budget, RTL of commit
       fef560d)
     - 46,541
     - 6,414.6
     - +300.7 / +495.5
     - +54.9 / +22.8
     - 0, 0
     - pass (61 min beside ``make detection``, 15.1 GB in detailed routing).
       Its worst path, ``kill_i`` to ``done_o``, is an input-to-output path of
       its port budget
   * - ``lnt_det_rscan`` (block of ``lnt_det``, port budget, RTL of commit
       fef560d)
     - 51,932
     - 7,124.4
     - +185.0 / +486.5
     - +54.0 / +21.7
     - 0, 0
     - pass (61 min after synthesis beside ``.ci/run``, 17.4 GB in detailed
       routing)
   * - ``lnt_ingress`` (flat budget, RTL of commit bd1a18d)
     - 22,743
     - 2,684.2
     - -776.2 / -616.4 on 560 endpoints
     - +82.2 / +37.6
     - 0, 0
     - miss. The worst paths run from ``entry_cfg_i`` to ``ctx_open_o`` and
       from ``beam_req_i`` to ``buf_req_o``, input to output, which the flat
       budget cannot hold. The attempt before it, at 20% utilization, stopped
       in pin placement with 4,851 pins against 4,464 positions
   * - ``lnt_ingress`` (port budget, RTL of commit bd1a18d)
     - 22,354
     - 2,543.4
     - +486.9 / +683.5
     - +82.0 / +37.1
     - 0, 0
     - pass (47 min on 3 cores beside ``.ci/run``, 10.1 GB in detailed
       routing)
   * - ``lnt_ingress`` (port budget of commit bd1a18d, RTL of commit 5f88164)
     - 22,417
     - 2,611.3
     - +490.2 / +688.6
     - +81.8 / +35.8
     - 0, 0
     - pass (32 min on 4 cores beside tests, 11.2 GB). Its worst path runs
       from the TREADY flip-flop to the port
   * - ``lnt_ingress`` (port budget and RTL of commit f88f560, the current
       logic)
     - 21,988
     - 2,559.1
     - +487.4 / +685.9
     - +82.9 / +37.1
     - 0, 0
     - pass (52 min on 4 cores beside CI and proofs, 11.2 GB in detailed
       routing). Its worst path runs from the TREADY flip-flop to the port
   * - ``lnt_rpt`` (flat budget, 20 ps hold margin, RTL of commit bd1a18d)
     -
     - 8,217 after global routing
     - -736.6 at WC after global routing
     -
     -
     - not finished. Detailed routing was stopped by the kernel at 9.5 GB in
       its first pass (4,113 violations left at 90%), beside the layout of
       ``lnt_ingress``. Its worst path, ``ctx_resetting_i`` to
       ``ring_state_o``, is an input-to-output path that its port budget now
       covers
   * - ``lnt_rpt`` (port budget, 20 ps hold margin, RTL of commit bd1a18d)
     - 26,986
     - 8,176.3
     - +296.0 / +517.6
     - +65.6 / +25.2
     - 0, 0
     - pass (about 53 min on 3 cores beside another layout, held for an hour
       at the start of detailed routing so that the two did not meet in it,
       10.7 GB in detailed routing). Its worst path runs from the
       ``rec_ready_o`` flip-flop of the store to the port. The RTL of this
       release adds only assertions to ``lnt_rpt``
   * - ``lnt_desc_q`` (port budget, 20 ps hold margin, RTL of commit
       bd1a18d)
     - 45,770
     - 6,265.8
     - +63.2 / +279.5
     - +80.5 / +9.0
     - 0, 0
     - pass (1 h 22 min on 4 cores beside another layout and synthesis, 14.1
       GB in detailed routing). Its worst paths run from the flip-flops of
       ``entry_cfg_o`` to the port. Under the flat budget it misses by
       -1,149.1 ps after synthesis on ``commit_entry_i`` to ``ctx_state_o``
   * - ``lnt_seq`` (port budget, RTL of commit bd1a18d)
     - 24,508
     - 2,524.2
     - +158.7 / +583.8
     - +78.7 / +31.5
     - 0, 0
     - pass (35 min of detailed routing and reports on 4 cores beside CI,
       resumed from global routing, 11.7 GB in detailed routing). Its worst
       paths, ``entry_cfg_i`` and ``report_start_i`` to ``proc_busy_o``, are
       input-to-output paths of its port budget. It is floorplanned at 14%
       for its 4,954 port bits, after an attempt at 16% stopped in pin
       placement, and a second attempt was stopped in detailed routing to
       keep memory for the layout of ``lnt_desc_q``
   * - ``lnt_desc_q`` (port budget of commit 9456de5, 20 ps hold margin, RTL
       of commit 84f9362)
     - 45,678
     - 6,251.9
     - +44.8 / +330.9
     - +81.0 / +30.1
     - 0, 0
     - pass (64 min on 4 cores beside tests and helpers' builds, 14.0 GB in
       detailed routing). Its RTL is that before the held-entry allocation
   * - ``lnt_seq`` (port budget of commit 9456de5, RTL of commit 19314b8, the
       current logic)
     - 25,109
     - 2,608.7
     - +141.2 / +610.5
     - +82.9 / +37.2
     - 0, 0
     - pass (41 min on 4 cores beside tests, 11.9 GB in detailed routing).
       Its worst path runs from ``slot_idx_q`` to ``proc_busy_o``
   * - ``lnt_desc_q`` (port budget and RTL of commit e4dd778, the current
       logic, 20 ps hold margin)
     - 46,359
     - 6,299.7
     - +69.1 / +279.0
     - +72.2 / +4.4
     - 0, 0
     - pass (81 min on 4 cores beside tests and synthesis, 13.9 GB in
       detailed routing). Its worst paths run from the flip-flops of
       ``ctx_resetting_o`` and ``entry_cfg_o`` to the port
   * - ``lnt_ingress`` (port budget and RTL of commit e4dd778, the current
       logic)
     - 22,253
     - 2,635.1
     - +445.3 / +674.5
     - +81.9 / +37.1
     - 0, 0
     - pass (87 min on 4 cores beside ``.ci/run``, 11.9 GB in detailed
       routing). Its worst path runs from the claim index of the queue to the
       row record of ``lnt_ingress_row``

The rows of ``lnt_desc_q``, ``lnt_ingress``, ``lnt_rpt`` and ``lnt_seq`` higher
in the table are runs on RTL before the repairs of section 3.3, and for the
first three before the cell contexts. The rows after them are their layouts on
the RTL of commit bd1a18d, and all four pass. ``lnt_rpt`` has that RTL in this
release apart from assertions. ``lnt_desc_q``, ``lnt_seq`` (with
``lnt_seq_job``) and ``lnt_ingress`` changed after commit bd1a18d, when the
entries of a reset context came to be freed at once and kept from the work of
their ended occasions, and a held entry came to be given out last (section
3.3). On the current logic ``lnt_desc_q`` passes with the port budget that
``make budget`` gives on commit 2cc4487, ``lnt_seq``, whose RTL is unchanged
since commit 9456de5, passes with the budget of that commit, and
``lnt_ingress`` passes with its budget of commit 2cc4487. A layout of ``lnt_desc_q`` on commit 84f9362,
before the held-entry allocation, also passed.

The budgets of the other units are those of commit bd1a18d, and that of
``lnt_seq`` is of commit 9456de5. On the timing of the current logic ``make
budget`` makes their ports at most 93.1 ps tighter (``reset_stale_i`` of
``lnt_seq``, whose layout has +141.2 ps), 44.8 ps for ``lnt_occ_buf``, 30.3 ps
for ``lnt_rpt``, 26.5 ps for the ``lnt_det`` scans and 24.9 ps or less for
the rest, which is less than the worst setup slack of every one of their
layouts that passed, so they were not laid out again.

``lnt_pwr`` was laid out in an earlier run, and its RTL has not changed since.
The rows of ``lnt_white_lane`` and ``lnt_occ_buf`` are runs on
the RTL of commit 73296dc, and a row that names a commit is a run on the RTL of
that commit. The other rows are runs on earlier RTL of the same units.

9 Formal
========

``make formal`` runs the proofs in the following table. Each property is also a
concurrent assertion that runs in a Verilator simulation of the same harness at
full size. In the proofs through the sequencer and the writer, the other units
are free environments that keep to their handshakes, and the assumptions are
written out in ``dv/formal/fv_lnt_seq_rpt.sv``. The bounds are discussed in
section 11.3.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine
     - Result
   * - ``fifo_d2``, ``fifo_d3``
     - FIFO order and count at depth 2 and 3
     - abc pdr
     - unbounded
   * - ``occ_buf``
     - A buffer half has at most one owner
     - abc pdr
     - unbounded
   * - ``desc_q``
     - At queue depth 2, each root slot is owned at most once and the staging
       slot never, pointers in order
     - abc pdr
     - unbounded
   * - ``rpt_order+rpt_commit+rpt_ring``
     - Reports commit in the order they complete, which is push order with one
       context, and every commit names a complete report of a queue entry, so
       none commits twice, in the report writer (``rpt_order``). The producer
       index moves only with no response outstanding and no error in the
       attempt, by exactly the report length (``rpt_commit``). Every burst
       stays inside the ring and below the consumer index (``rpt_ring``).
       The 18 harness invariants hold.
     - abc bmc3
     - bounded, depth 16
   * - ``rpt_progress``
     - A complete report of up to 4 records commits within 40 cycles when the
       ring has room and memory answers at once
     - smtbmc (Yices)
     - bounded, depth 48
   * - ``rpt_order_wrap+rpt_commit_wrap+rpt_ring_wrap``
     - The three properties above and 18 harness invariants across the ring
       end, from an idle writer whose producer index is within 4 records of the
       end of a 66-record ring
     - smtbmc (Bitwuzla)
     - bounded, depth 20
   * - ``rpt_ctx_order``
     - With 2 contexts and 3 queue entries, every commit is of a complete
       report that is the oldest of its context, on the ring of that context
       with its status, a complete report stays in the store until its
       commit, and bursts of two contexts are never open together, with
       context resets, bus errors and resumes allowed
     - abc bmc3
     - bounded, depth 20
   * - ``rpt_ctx_progress``
     - With 2 contexts, a complete report of context 0 whose ring is enabled,
       not halted and has room commits within 40 cycles while context 1 has
       no report that it can write, with reports of up to 2 records and a
       memory that waits at most 1 cycle on each channel
     - abc bmc3
     - bounded, depth 44
   * - ``rpt_ctx_reset``
     - From the second cycle of a context reset the context commits nothing
       and shows no report, bus error, halt, ring-full or producer index, and
       it is quiet within 8 cycles of the response of its last open burst
     - abc bmc3
     - bounded, depth 24
   * - ``seq_rpt_order_d2``, ``seq_rpt_order_d3`` (outside CI, ``make
       formal-deep``)
     - Through ``lnt_seq`` and ``lnt_rpt`` with one context at queue depth 2
       and 3, every write attempt starts with the header of the oldest queued
       descriptor, and every commit names the entry of that descriptor, with
       aborts, dropped occasions, bus errors and resumes
     - smtbmc (Bitwuzla)
     - bounded, depth 29
   * - ``seq_rpt_abort_d2``, ``seq_rpt_abort_d3`` (outside CI, ``make
       formal-deep``)
     - Through ``lnt_seq`` and ``lnt_rpt`` with one context, a report says
       ABORTED exactly when an abort hit its descriptor, and ABORT_MISS is
       raised exactly for the aborts that miss
     - smtbmc (Bitwuzla)
     - bounded, depth 24
   * - ``seq_rpt_reset_abort_d2``, ``seq_rpt_reset_abort_d3``, outside CI
       (``make formal-resets``)
     - The properties of ``seq_rpt_abort_*`` with context resets and the
       drop strobe of the detector driven, and in addition each descriptor
       leaves once, by its report start or settled in a reset, a job held by
       the detector is settled only by its own drop, which frees its entry,
       no descriptor pushed after a reset is silenced, and the held and
       next-to-leave views of ``lnt_seq`` follow the detector queue
     - smtbmc (Bitwuzla)
     - bounded, depth 24
   * - ``seq_rpt_reset_order_d2``, ``seq_rpt_reset_order_d3``, outside CI
       (``make formal-resets``)
     - The properties of ``seq_rpt_order_*`` with context resets and drops
     - smtbmc (Bitwuzla)
     - bounded, depth 29
   * - ``shift_plan_items``
     - Plan item protocol of ``lnt_shift_plan``: tag and order of the items, no
       gap from the last root plan to the PLAN_END, stalled item held, flush
       clears, first item no earlier than the fifth cycle
     - abc bmc3
     - bounded, depth 27
   * - ``plan_chan_drain``
     - Through ``lnt_det_plan`` with 2 job slots, every item of an aborted
       occasion is dropped in each cycle after the abort without a flush, and
       the planner leaves it within 20 cycles
     - abc bmc3
     - bounded, depth 17
   * - ``plan_chan_owner``
     - Through ``lnt_det_plan``, every item taken belongs to the occasion of
       the accumulating job and that occasion is not aborted
     - abc bmc3
     - bounded, depth 17
   * - ``plan_chan_drop``
     - Through ``lnt_det_plan``, only items of aborted occasions are dropped,
       also when a later occasion reuses an aborted tag
     - abc bmc3
     - bounded, depth 17

Proofs that share a harness, its parameters and a depth run as one proof, whose
name joins theirs with ``+``, because the solver would otherwise unroll the
same model once for each of them. A joined proof passes only if every
assertion of its parts holds at every step up to the depth, which is what the
parts proved one by one. The harnesses of the report writer share one memory
responder (``dv/formal/fv_lnt_wr_mem.sv``).

The times of the joined proofs and of the separate proofs that they replace
are given in the following table. Both were measured within ``make formal``
with ``JOBS=2``, in two runs one after the other on the shared machine, at
load averages sampled between 16 and 34 on eight cores and beside the formal
runs of other trees, so the figures are noisy. ``rpt_ctx_progress``, which is unchanged, took 139 s
in the first run and 572 s in the second.

================================================  ======================  ========
Proof                                             Separate                Joined
================================================  ======================  ========
``rpt_order+rpt_commit+rpt_ring``                 860 + 809 + 662 s       390 s
``rpt_order_wrap+rpt_commit_wrap+rpt_ring_wrap``  629 + 509 + 918 s       1,018 s
================================================  ======================  ========

The whole ``make formal`` with the joined proofs passed with ``JOBS=2`` in
2,809 s of wall time and 5,289 s of summed proof time, of which
``seq_rpt_order_d3`` took 1,634 s. With the separate proofs in its place the
sum would have been 8,268 s. The first run was stopped after the separate
proofs to leave the machine to the second, so the wall time of a whole run
with them was not measured.

The engines of the joined proofs were then compared in pairs run side by side
at load averages of 4 to 9. On ``rpt_order+rpt_commit+rpt_ring`` abc bmc3
passed in 175 s and smtbmc with Yices in 286 s, so the proof now uses abc
bmc3. On the ``_wrap`` proof smtbmc with Bitwuzla passed in 375 s, while abc
bmc3 had reached frame 15 of 20 after about 320 s and was stopped, so that
proof keeps Bitwuzla. A run of ``seq_rpt_order_d3`` with abc bmc3 in the same
period had finished frame 25 of 29 after 533 s and was stopped, so it also
keeps Bitwuzla. The whole ``make formal`` above was run with Yices on the
first proof, and its target alone later passed with abc bmc3 in 176 s.

10 Mutants and Coverage
=======================

10.1 Mutants
------------

``make mutants`` runs every row of ``dv/mutants/mutants.tsv`` against its
catching test on a copy of the tree, and a row whose test is ``eqy`` is proved
equal to the RTL by eqy instead. The target is 30 rows with at most 2 waived.
In ``.ci/run`` at commit ccad265, the release RTL, it ran 83 rows in 792 s:
80 killed, m082 proved equivalent by eqy, and m017 and m046 waived. The run
of commit 0f99ac3 took 476 s, and its figures are given in the following
table.

========================  =================
Figure                    Rows
========================  =================
In the table              77
Killed                    74
Proved equivalent by eqy  1 (m082)
Waived as equivalent      2 (m017 and m046)
========================  =================

Commit f08e590 removed row m089, whose line of ``rtl/lnt_det.sv`` is gone.

With the cell contexts the table has 79 rows. Their interfaces removed or
rewrote the lines of 16 rows, which left the table by the rule of its header
(m001, m008, m011, m024, m031, m038 to m041, m062, m063, m067, m077, m079, m083
and m086). Twenty rows, m092 to m111, were then drawn by ``shuf`` over the RTL
lines changed since commit f08e590 (``dv/mutants/draw.py --seed 2912 --count
20 --changed f08e590``), 10 in control and 10 in the datapath. Row m107 does
not build and left the table. Five rows survived the test recorded by the
draw and are caught by the test that the table names: m100 by ``det_flush``
until its row left the table, m101 by ``regs_large``, and m099, m104 and m110
by new cases of ``desc_q_large`` (the weight lock of a queued beam occasion
and the limits of PREAMBLES, LOAD and RETRY_LOAD). In ``.ci/run`` at commit 113e062 ``make
mutants`` ran 78 rows: 75 killed, m082 proved equivalent by eqy, m017 and m046
waived. Row m098 was out of the table in that run, because a later change had
removed its line; that change was reverted, the row went back with its line,
and a run of it alone killed it with ``seq_large``.

The timing and review fixes after commit f3c227c (the registered detector
flush, the one-hot read path of the register file and the fixes listed in
section 3.2) rewrote the lines of rows m072, m092, m098 and m100, which left
the table. Eight rows, m112 to m119, were drawn by ``shuf`` over the lines
changed since commit f3c227c (``dv/mutants/draw.py --seed 2212 --count 10
--changed f3c227c``), 5 in control and 3 in the datapath, because the changed
lines held no further datapath candidate. Rows m113 and m116 survived the
tests first recorded and are caught by ``top_ctx_coll_commit_push_small`` and
``top_regs_small``, which the table now names. Rows m114 and m115 are caught
by assertions of the mutated module (``OneFirst_A`` of ``lnt_seq`` and
``OneEntryQueued_A`` of ``lnt_det``), not by a check against the model.

The repairs of section 3.3 moved rows but removed none. Seven rows, m120 to
m126, were drawn by ``shuf`` over the lines changed since commit 60fb40d
(``dv/mutants/draw.py --seed 1223 --count 10 --changed 60fb40d``), 5 in
control and 2 in the datapath, because the changed lines held no further
datapath candidate. Row m124 survived ``rpt`` at first: with it, a ring halted
with a reload pending held back the reports of every other ring. ``rpt`` now
checks that the other rings go on while a moved ring waits for its resume, and
kills it. Row m076 survived ``ingress_large`` once the repaired ingress reached
its line only in beam mode, which the ingress testbench does not send, and
``top_beam_errors_small`` now names it and kills it. In ``.ci/run`` at commit
8c0ec2f ``make mutants`` ran 90 rows: 87 killed, m082 proved equivalent by
eqy, m017 and m046 waived.

The second kept entry of the plan store moved four rows and removed none. Two
rows, m127 and m128, were drawn by ``shuf`` over the lines changed since
commit e9c6cc9 (``dv/mutants/draw.py --seed 1224 --count 4 --changed
e9c6cc9``), both in control, because the changed lines held no datapath
candidate. Row m128 survived ``det_rs_abort_reset_sweep``, and
``det_rs_plan_full_queue``, written for it, now names it and kills it. In
``.ci/run`` at commit c97d16b ``make mutants`` ran 92 rows: 89 killed, m082
proved equivalent by eqy, m017 and m046 waived.

The repairs of entry reuse after commit 04a2b3a added rows m132 to m134,
drawn by ``shuf`` over the lines changed since that commit
(``dv/mutants/draw.py --seed 1224 --count 6 --changed 04a2b3a``), all in
control. Row m134 survived its first test and is caught by
``top_beam_lock_release_small``. The later repairs (the held-entry
allocation, the drain context and the plan store of ``lnt_det``) moved rows
and removed none, and m134 follows its condition to the line of the signal
that now holds it. Rows m135 to m137 were drawn over the lines changed since
commit 84f9362 (``dv/mutants/draw.py --seed 1225 --count 6 --changed
84f9362``), all three in control, because the changed lines held no datapath
candidate. None was killed by the test first recorded. Rows m135 and m137 are
caught by ``top_ctx_plan_reuse_small`` and ``top_beam_lock_release_small``.
Row m136, which drops another occasion's plan item at a reset kill, survived
``det_random_short`` and five top-level reset tests, and
``det_reset_plan_rest``, written for it, now names it and kills it. In
``.ci/run`` at commit 5e975de ``make mutants`` ran 100 rows: 97 killed, m082
proved equivalent by eqy, m017 and m046 waived.

The 14 rows of the beam front end (m072 to m085) were drawn by ``shuf`` over
the lines changed since commit 80c52e6, 7 of them in control. Rows m086 to
m088, and m089 before its removal, were drawn over the lines changed since
commit 729b057. Rows m090 and m091 were placed by hand on the ghost-term
comparison of ``lnt_det_rscan`` (section 11.9).

The rows for the preamble-free source (m038 to m046, m051 to m056) were placed
on the new lines with the fault that ``dv/mutants/draw.py`` lists for each
line, not drawn by ``shuf``, because the script could not then restrict a draw
to given lines. It can now (``--changed REV``), and the rows of the restricted
sets (m057 to m070) were drawn with it by ``shuf`` over the lines changed since
commit 73296dc. Row m062 survived the test recorded by the draw,
``det_rs_type_a``, which aborts no occasion, and was caught by
``det_rs_flush_late`` until its row left the table. Row m046 survives and is
waived as equivalent with its reason in the table, the second and last waiver
the table allows. Rows m033, m035 and m013 left the table because their lines
were removed or rewritten.

10.2 Coverage
-------------

``make coverage`` reports every RTL file and judges each against the goal of
90% of lines and of branches and every cover point hit. In ``.ci/run`` at
commit c97d16b, on earlier logic, it ran 330 tests (328 passed and
the 2 known failures of ``top_reset_missing_*``) with a regression of 2,052 s
on 3 jobs beside other jobs, and measured 99.3% of lines and 98.9% of branches
overall, with 164 of 164 cover points hit and 8 exclusions kept with their
reasons. In ``.ci/run`` at commit 0523ab3 (the current logic) it ran 365
tests, none failing, with a regression of 1,128 s on 8 jobs beside a layout,
and measured 99.4% of lines and 98.9% of branches overall, with 183 of 183
cover points and 8 exclusions. The lowest files were ``lnt_ingress_store`` at
93.9% of lines and ``lnt_chol_stream`` at 92.9% of branches. In ``.ci/run`` at
commit ccad265, the release RTL, it ran 291 tests in 1,000 s on 8 jobs beside
other jobs and measured 99.3% of lines and 98.8% of branches overall. The
lowest file had 93.2% of lines (``lnt_det_plan``) and the lowest 92.3% of
branches (``lnt_white_lane``), 157 of 157 cover points were hit, and 6
exclusions are kept with their reasons. At commit 113e062 it ran 254 tests
and measured 99.2% and 98.9% with 154 of 154 cover points. In ``.ci/run`` at commit 0f99ac3, before the
contexts, it ran 227 tests in 491 s and measured 99.3% and 98.6%, with 131 of
131 cover points. The table below is that of commit 0f99ac3.

The files are grouped by unit in the following table (common holds the FIFO,
RAM, clock gate and reset wrappers). The lowest files are ``lnt_ingress_store``
at 93.9% of lines and ``lnt_white_lane`` at 92.3% of branches.

=============================  ================  ================  ============
Unit                           Lines             Branches          Cover points
=============================  ================  ================  ============
ingress                        172/174 (98.9%)   128/130 (98.5%)   14/14
beam                           189/189 (100.0%)  102/102 (100.0%)  17/17
occ_buf                        21/21 (100.0%)    16/16 (100.0%)    1/1
regs                           171/171 (100.0%)  56/56 (100.0%)    6/6
desc_q                         142/142 (100.0%)  68/70 (97.1%)     15/15
seq                            81/81 (100.0%)    107/108 (99.1%)   14/14
cov                            245/249 (98.4%)   94/98 (95.9%)     6/6
chol                           322/330 (97.6%)   103/106 (97.2%)   3/3
comb                           179/179 (100.0%)  49/52 (94.2%)     1/1
white                          300/300 (100.0%)  118/122 (96.7%)   3/3
zc                             72/72 (100.0%)    46/46 (100.0%)    0/0
corr (with the shift planner)  359/367 (97.8%)   171/174 (98.3%)   19/19
ifft                           100/100 (100.0%)  76/76 (100.0%)    3/3
det                            617/618 (99.8%)   353/354 (99.7%)   23/23
rpt                            66/66 (100.0%)    78/78 (100.0%)    2/2
pwr                            5/5 (100.0%)      4/4 (100.0%)      0/0
top                            26/26 (100.0%)    0/0 (100.0%)      4/4
common                         19/19 (100.0%)    42/42 (100.0%)    0/0
=============================  ================  ================  ============

Verilator counts lines inside procedural blocks only, so continuous assignments
are not part of the line figure. The cover points are the ``LNT_COVER`` points
of the RTL. The top-level reset test also fails unless it reaches a reset
during the factorization with the next occasion queued. The coverage exclusions
and their reasons are in ``dv/coverage_exclusions.txt``.

11 Known Issues in Detail
=========================

Each known issue of ``README.md`` is given here with its figures and reasons.

11.1 Synthesis and Timing
-------------------------

The first release with the cell contexts missed setup in ``make
synth-small`` (-455.8 ps at WC on commit b6895c1 and -438.9 ps on commit
f3c227c) on a loop from the detector's report start through the sequencer's
abort decision against the oldest descriptor of the context and the detector
flush to the restricted-set scan and the free list of the descriptor pool. A
first attempt with a registered abort target and a per-bank detector kill
reached -90.7 ps but failed the coverage build of ``seq_small`` and left row
m100 uncaught, and was taken out. The release finds the abort target from
registered state and registers the flush in the detector, and the race that
had failed ``seq_small`` turned out to be older than that change and is fixed
in ``lnt_seq_job``. The read path of the register file, whose multiplexer
spanned five pages, is decoded one-hot and ORed per page. ``make synth-small``
then meets setup with +249.1 ps at WC on commit 26247f8, and the worst paths
are the APB read decode again.

The linked large build is timed before placement only. Its hold at BC is -2.0
ps on 288 macro data pins, left to the hold repair of the layout, and no
netlist of the large build was simulated.

In ``make synth-large`` of commits 73296dc and 006c55b the worst path of the
whole large build was inside ``lnt_white``, +41.0 ps at WC from the accumulator
shift of ``op_acc`` to the accumulators of the 16 lanes. From commit 4f36141
the lane registers its accumulator controls at its ports (the shift two stages
ahead, applied in the term stage), with no change of behaviour or cycle count.
In ``make synth-large`` of commit fef560d ``lnt_white`` linked with its blocks
has +568.6 ps at WC, and the worst path of the whole build is the APB read
decode at +402.8 ps. The lane alone meets the flat budget with +546.3 ps at WC
and +753.9 ps at BC after synthesis (``make pnr-synth-lnt_white_lane``), and it
was not laid out again with the flat budget.

The timing run of the linked large build needs 10.3 GB and its link 5.7 GB, so
it is run where 11 GB are free.

Up to commit 729b057 ``lnt_beam_lane`` missed the flat port budget alone
(-474.9 ps at WC from ``sample_re_i``), because the sample operands reached the
multipliers from a register in ``lnt_beam``. From commit 2dabdc9 every lane
registers its own sample operands, and the first flag and exponent of the beat
for its align stage, with no change of behaviour or cycle count. The sample
registers add 1,400 flip-flops to the large build and 200 to the small build
(200 in each lane, less the 200 of the former shared register). On the RTL of
commit fef560d ``make synth-unit-small-lnt_beam`` passes with +719.3 ps of
setup at WC and +1,573.3 ps at BC and +59.6 / +3.0 ps of hold, 68,306 cells
(inside the unit, register to register).

``lnt_seq`` keeps combinational paths from its inputs to ``det_flush_o`` and
``det_flush_entry_o``, because the collision rule for an abort racing a report
start is decided in the same cycle (the detector registers the flush before it
acts on it), and to the unit starts and the transform
handshake. In ``make synth-small`` these paths have more than half a period of
slack, and the paths between units with less are listed in ``doc/design.rst``.

11.2 Layout and Port Budgets
----------------------------

``make pnr`` passes for 8 of the 10 units laid out whole (``lnt_pwr``,
``lnt_regs``, ``lnt_desc_q``, ``lnt_ingress``, ``lnt_rpt``, ``lnt_cov``,
``lnt_chol``, and ``lnt_seq`` with its port budget) and for all 11 blocks (``lnt_det_acc``,
``lnt_det_thresh``, ``lnt_zc``, ``lnt_beam_lane``, and with port budgets
``lnt_white_lane``, ``lnt_white_out``, ``lnt_ifft_sdf``, ``lnt_ifft_sdf_even``,
``lnt_det_scan``, ``lnt_det_rscan`` and ``lnt_beam_weights``).

Two units are misses after two attempts or more, each with its best figure
after global routing at WC: ``lnt_comb`` +14.8 ps of setup and +41.8 ps of hold
(second detailed routing ended at 931 violations), and ``lnt_occ_buf`` with its port budget +313.7 ps and +45.5
ps with 32 maximum-slew violations (RTL of commit 73296dc, its detailed routing
stopped by the kernel twice, at 11.4 GB and 14.9 GB, beside other jobs).
``lnt_comb`` needs a layout slot of about 15 GB of its own. ``lnt_chol``,
whose three earlier attempts were stopped the same way, passed in a slot of its
own on the RTL of commit ac3a6a1 (11.9 GB in detailed routing).

On the final RTL and its budget ``lnt_occ_buf`` did not reach routing in two
more attempts: at 40% utilization the detailed placement in clock tree
synthesis could not place 9 of the 1,663 hold buffers that the hold repair to
20 ps put on the write pins of its 16 macros, and at 30% the detailed placement
after global placement could not place 27 of its wire buffers. The first layout
of ``lnt_occ_buf`` with its port budget stopped in clock tree synthesis at its
buffer limit with -350 ps of hold at the macro pins, because the budget's
minimum delays leave out the clock tree of the launching flop, so the minimum
delays of every budget now keep the flat 20% (``doc/design.rst`` section 7.1).

The cause of the hold buffers was the macro placement. The write pins of the
macros are driven from the unit's input ports through a multiplexer, with the
flat minimum input delay, and the automatic macro placer left 4 um between
facing pin edges, so the macro clock arrived 492 ps late at BC with a 388 ps
slew at the clock pins and 1,191 write pins missed hold. ``lnt_occ_buf`` now
places its macros by script (``syn/lnt_occ_buf_macros.tcl``) in two rows of
four columns, the two macros of a bank facing each other across a 20 um
channel and every clock pin at the gap between the rows, with the clock input
on the die edge in line with that gap (``syn/lnt_occ_buf_pins.tcl``). The
clock period, the 20 ps hold margin and the 40% utilization are unchanged. On
this floorplan clock tree synthesis inserted 1 hold buffer, the macro clock
latency is 268 ps at BC, and after global routing (0 overflow) a query of the
saved database gives +631.5 / +921.1 ps of setup and +104.4 / +49.3 ps of hold
at WC / BC. Both layouts on it were stopped by the kernel in the first
iteration of detailed routing, at 17.3 GB (4 router threads, 51 min) and
17.0 GB (2 threads, resumed from global routing, 46 min), beside a synthesis
and simulations, so ``make pnr-lnt_occ_buf`` printed no figures. The router's
memory did not follow its thread count, so its detailed routing needs the
machine alone.

Under the flat budget of 40% of the period, ``lnt_desc_q``, ``lnt_ingress``,
``lnt_rpt``, ``lnt_seq``, the output block of ``lnt_white``, the stages of
``lnt_ifft``, the scan of ``lnt_det`` and the weight memory block of
``lnt_beam`` cannot meet timing alone, because paths run straight from an input to an output or through long logic after an input. The
worst at synthesis were ``lnt_seq`` -1,117.7 ps (``report_start_i`` to
``det_flush_tag_o``), ``lnt_white_out`` -764.1 ps (``streams_log2_i`` to
``rexp_wr_o``), ``lnt_det_scan`` -682.2 ps (``kill_i`` to ``done_o``) and
``lnt_ifft_sdf`` -227.1 ps (from ``in_data_i``).

These units take one budget per port from the full-design timing of
``make synth-small``. With the budgets of commit 39c59de each met setup after
synthesis alone, so no port had to be registered. ``lnt_seq`` was laid out with
its budget and passes. ``lnt_white_lane`` had -797.7 ps from ``acc_shift_i``
under the flat budget and passed its layout with its budget on the RTL of
commit 73296dc, and since commit 4f36141 it meets the flat budget alone. On the
RTL of commit fef560d and its budgets ``lnt_white_out``, ``lnt_ifft_sdf``,
``lnt_ifft_sdf_even``, ``lnt_det_scan`` and ``lnt_det_rscan`` pass their
layouts.

A port budget gives each side of a boundary the whole slack of the path, so two
neighbours laid out alone are not checked against each other, and the budgets
must be generated again after an RTL change (``doc/design.rst`` section 7.1).
The budgets of ``lnt_desc_q``, ``lnt_ingress``, ``lnt_rpt`` and ``lnt_seq`` in
``syn/budget/`` come from ``make synth-small`` of commit bd1a18d, and the
others from that of commit 26247f8, as the header of each file states. The
logic of ``lnt_corr`` around ``lnt_zc`` has no smaller legal size and was not
laid out, and neither were stages 0 to 5 of ``lnt_ifft`` or the logic of
``lnt_det`` and ``lnt_white`` outside their laid-out blocks.

``lnt_beam`` is laid out as its two blocks, one MAC lane (``lnt_beam_lane``,
the lane count of the small build is 2) and the weight memory block
(``lnt_beam_weights``), not whole, and its control and read-modify-write
pipeline outside the blocks is only synthesized. The first layout of
``lnt_beam_weights`` under the flat budget missed setup by -554.3 ps at WC on
one path from ``req_i`` to ``load_grant_o``, an input-to-output path of one
gate that the flat budget leaves 20% of the period for. It takes a port budget
from ``make budget`` since, and passes with it.

The port budgets of ``syn/budget/`` were generated again by ``make budget``
from ``make synth-small`` of commit fef560d, the final RTL (156 s, 4.3 GB), for
eight blocks with ``lnt_det_rscan`` and ``lnt_beam_weights``. Each block whose
budget changed was synthesized alone with it (``make pnr-synth-<unit>``) and
meets setup and hold at both corners, at WC ``lnt_occ_buf`` +1,289.8 ps,
``lnt_seq`` +598.2 ps, ``lnt_white_out`` +1,161.6 ps and ``lnt_det_rscan``
+427.2 ps of setup. Every block with a budget except ``lnt_occ_buf`` was laid
out with it on that RTL and passes. ``lnt_beam_lane`` meets the flat budget and
needs none.

Hold between units is timed by ``make hold-units`` on the netlist of ``make
synth-small`` of commit bd1a18d. Every register and macro clock pin is given
the clock latency range of a laid-out unit, the launch clock at its low end
and the capture clock at its high end plus 50 ps, and only paths launched in
one unit and captured in another are counted. The cells of the top netlist
count as one more unit. The range spans the sink latencies of the units laid
out on the RTL of commit bd1a18d, which are given in the following table at
the rising edge.

===============  ===================================  ===============  ===============
Unit             Stage                                WC (ps)          BC (ps)
===============  ===================================  ===============  ===============
``lnt_ingress``  routed                               199.3 to 243.0   118.5 to 151.2
``lnt_desc_q``   global routing                       139.3 to 310.5   87.7 to 206.9
``lnt_seq``      global routing                       211.8 to 260.3   137.0 to 179.7
``lnt_rpt``      global routing, before its budget    227.6 to 363.8   152.9 to 286.1
===============  ===================================  ===============  ===============

The top-level clock tree is taken to deliver the clock to the root of every
unit and to the flops of the top within 50 ps of each other at each corner,
which is about the hold skew that clock tree synthesis reached inside
``lnt_ingress`` and ``lnt_seq`` (45 and 48 ps). The result is given in the
following table.

=======  ===========  ============  =========  =========  ===========
Corner   Launch (ps)  Capture (ps)  Endpoints  Violators  Worst slack
=======  ===========  ============  =========  =========  ===========
WC       139          414           28,336     15,069     -202.1 ps
BC       88           336           28,336     26,408     -214.2 ps
=======  ===========  ============  =========  =========  ===========

Hold fails between units under this estimate, a miss. Of the 100 pairs of
units with a path between them, 88 fail at WC and 98 at BC. The worst are
``u_regs`` to ``u_desc_q`` (``root_we_o`` to ``root_wr_q``, -202.1 / -214.2
ps), ``u_regs`` to ``u_beam`` (-197.2 / -211.6 ps) and ``u_rpt`` to
``u_regs`` (-183.2 / -205.2 ps). Because every clock pin gets the same range,
the slack of a boundary path is its slack on ideal clocks less the spread
between launch and capture (275 ps at WC and 248 ps at BC). The least slack
on ideal clocks is +72.9 ps at WC and +33.8 ps at BC. A top-level tree that
balanced the insertion delays of the units would still leave the spread of
sink latencies inside a unit (171 ps in ``lnt_desc_q`` at WC), so the
boundaries need hold buffers on their nets, placed by a layout of the linked
design, which no run has made. The run takes 278 s and 3.8 GB.

The estimate assumes that the sinks of every unit lie within the range of the
four units measured and that the top-level tree meets the 50 ps rule. The
data paths are timed before placement, without wire delay or the buffers of
the layouts, which understates their delay. A path that leaves a unit and
returns to it, and a path between blocks of one unit laid out apart, counts
as inside that unit and is not judged.

11.3 Formal Bounds
------------------

The proof of ``lnt_desc_q`` and its harness simulation tie the held set of
the ingress to zero, so the allocation that gives a held entry out last is
checked in simulation only. The plan channel proofs model aborts and no
context reset, so they tie the stale slots and the drop of a plan's rest at a
reset kill to zero. Left free, those two inputs let ``plan_chan_drop`` drop
the items of occasions that were never aborted, which the first ``.ci/run``
after the plan store repair reported as a failure of the proof.

The report writer proof from reset (``rpt_order+rpt_commit+rpt_ring``) is
bounded at depth 16, where a ring does not wrap. The ``_wrap`` proof starts
idle near the end of a 66-record ring and reaches a wrap within 20 cycles, at
that ring size and base and with reports of up to 4 records. Unbounded runs
(abc pdr, k-induction over the harness invariants) did not finish in five
minutes.

The two-context proofs (``rpt_ctx_order``, ``rpt_ctx_progress``,
``rpt_ctx_reset``) use the harness ``dv/formal/fv_lnt_rpt_ctx.sv`` with
``NumContexts`` = 2. The queue depth and the store are fixed at 16 entries in
the package, so the harness restricts the detector to entries 0 to 2 and to
reports of up to 2 records. Both rings are fixed at 66 records in a 13-bit
address space, with ring 1 at byte 3584 so that its bursts cross a 4 KB
boundary. The order and reset proofs start from reset.

The progress proof starts from an idle writer with an empty store and both
rings at any producer and consumer index, so ring 1 can be full from the
first cycle. Its memory keeps an address, a data beat or a due response
waiting for at most one cycle, and only bursts of context 1 meet errors,
because an error on a report of context 0 halts its own ring by design.
Context 1 counts as blocked while it has no complete report or its ring is
disabled, halted, resetting or without room for its oldest report. The
40-cycle bound covers one report of context 1 already in hand and the report
of context 0, each split at the ring end. The counter can start in the fourth
cycle, so depth 44 reaches the earliest violation of the bound and no later
one. A run with the bound at 20 and reports of 1 record fails at step 24,
which shows that the counter is reached.

A cover run of the same harness at depth 28 (smtbmc with Yices, run by hand
and not part of ``make formal``) reaches a commit of context 0 that waited
behind a complete report of context 1 at step 15, a reset of context 1 with
one of its bursts on the bus that ends quiet at step 16, and a commit of
context 0 after one of context 1 at step 26. The reset proof therefore covers
the burst case. The order proof covers one commit, which must be the oldest
of up to 3 complete reports, but not a second one. Runs of the order and reset
proofs at depth 28 and of the progress proof at depth 52 had not finished
after 17 to 20 minutes on the shared machine (at steps 22, 24 and 43) and
were stopped, so the depths were cut to those in the table.

The harness attributes a burst to the context of the ring that holds its
address, so the rings must not overlap. It ends a context reset only once the
writer shows the context quiet and the detector has left the report of that
context, as the queue side does. The producer index of a resetting context is
not checked in the cycle after a commit in the first cycle of the reset,
which section 5.6 of the specification allows. ``ctx_quiet_o`` can read 1 in
the first cycle of a reset while a record of the context, accepted in the
cycle before, sits in the write stage of the store, and it then falls for
one cycle. The record is dropped and no report is lost, so the proof requires
the quiet level to hold only from the second cycle of the reset.

At full size the simulation of the harness (16 entries, reports of up to 65
records, a memory that waits up to 3 cycles, random context resets and bus
errors on context 1) checks the same properties with a 600-cycle bound and
drains every report at the end.

Report order and the abort outcome through ``lnt_seq`` and ``lnt_rpt`` are
bounded at depth 29 and 24, with ``NumContexts`` = 1 and the other units as
free environments. The detector stand-in writes the detection records of a
report into the report store before its header. A flush that arrives before
the header has left stops the records, and the header then says ABORTED with
a count of zero. The proofs track the header at one free store address
(``dv/formal/fv_ram_tracked.sv``), so the header check holds for every slot.
The ring is fixed at 66 records and the host reads every committed record at
once, so ring-full stalls are not in the proofs, nor is a second context.

The harness takes a parameter ``Resets``. ``make formal`` runs it with
``Resets`` = 0, a context that is never reset, and ``make formal-resets``
runs the ``seq_rpt_reset_*`` proofs with resets, outside CI, because they take
up to an hour each. There a context reset is a free command, at least two
cycles apart from an abort or another reset. It removes the descriptors that
wait for data and ends on the conditions of the descriptor queue, after which
the queue is empty. An entry whose descriptor has neither started its report
nor been settled is then named stale to the sequencer and may be pushed again
at once, and a stale job in the job register keeps the writer and the
detector stand-in dropping the context until it has entered the detector, as
in the block. The stand-in silences every job it holds while the context drops,
a silent job offers no record, and the drop strobe is a free input limited to
a silent head while the detector clock runs. The pushes of the harness take
entries in pointer order, whereas the block takes the lowest free entry. The leave properties (``Checks`` bit
2) include that the releases of held jobs behind the cover points
``HeldLeftSilently_C`` and ``HeldLeftIdle_C`` of ``lnt_seq_job`` never fire.
These releases, by stamp order and by an idle detector, are backstops that the
block no longer needs, because ``lnt_det`` strobes every job that leaves, and
the two cover points are excluded from ``make coverage``
(``dv/coverage_exclusions.txt``).

A cover run of the order harness at queue depth 2 and depth
29 (smtbmc with Bitwuzla, run by hand and not part of ``make formal``)
reached an ABORTED header on the bus at step 17 and the first commit at step
20. It was stopped after about 5 minutes, before it reported its other two
targets (the header of a second report on the bus and the commit of that
report). The proofs are therefore known to reach one commit, and whether they
reach a second one was not established.
No unbounded engine was tried on the ported harness.

The run times of the proofs are given in the following table. The first two
columns are for the harness before the resets were added, alone with three
jobs and then within a whole ``make formal`` with ``JOBS=3``. The third is
for the present harness with ``Resets`` = 0, four proofs at once at load
averages of 12 to 16 from layouts, and the last for the ``seq_rpt_reset_*``
proof of the same row, run alone by ``sby -f`` at the same load. Each proof
has a timeout of 2,700 s.

====================  =====  ===============  ============  ======================
Proof                 Alone  ``make formal``  Resets off    With resets
====================  =====  ===============  ============  ======================
``seq_rpt_order_d2``  157 s  416 s            282 s         828 s
``seq_rpt_order_d3``  551 s  826 s            1,451 s       not run
``seq_rpt_abort_d2``  57 s   186 s            140 s         1,046 s
``seq_rpt_abort_d3``  234 s  368 s            607 s         stopped after 1,900 s
====================  =====  ===============  ============  ======================

On the current logic (commit 9456de5), run by ``make formal-proof-<name>``
beside CI, layouts and synthesis, ``seq_rpt_reset_order_d2`` passed in 1,375
s and ``seq_rpt_reset_abort_d2`` in 2,263 s (bounded at depths 29 and 24),
after a first attempt at a heavier load timed out at 2,700 s on both.
``seq_rpt_abort_d3`` passed in 1,326 s, ``seq_rpt_order_d3`` in 2,066 s and
``seq_rpt_reset_order_d3`` in 5,791 s. ``seq_rpt_reset_abort_d3`` had reached
step 22 of 24 after 2 h 10 min when it was stopped, and a second attempt on
commit 84f9362, whose RTL of the sequencer and the writer is the same, timed
out at its limit of 10,800 s in step 21 beside layouts and synthesis, so it is
undecided on this logic after two attempts. The repairs after commit 9456de5
change neither the sequencer nor the writer. On commit 2fbcb26, before the entries of a reset
context were freed at once, ``make formal-resets`` passed whole with a
timeout of three hours: ``seq_rpt_reset_abort_d3`` in 6,797 s and
``seq_rpt_reset_order_d3`` in 3,696 s, run side by side on two cores beside
other jobs.
``make formal-deep`` runs ``seq_rpt_abort_d3`` and ``seq_rpt_order_d3``
outside CI, because two cores cannot fit them beside the rest of CI. They
passed in 367 s and 634 s within the two-core ``.ci/run`` of commit d549e56,
before they left ``make formal``. A cover run of the abort
harness with resets at queue depth 2 (run by hand) reached a drop at step 7
and a drop of an entry after its reset had ended at step 8, on the RTL before
the entries of a reset context were freed at once. That cover run was not
repeated.

The simulation of the same harness (with resets) runs 200,000 cycles with
two instances, one at full size (16 entries, 8-bit tags, reports of up to 65
records) and one at the size of the proofs. It issues a context reset with a
chance of 0.2% and the drop strobe with 40% in each cycle, and the last 5,000
cycles drain the harness with no push, abort or reset and with a free ring
and memory, after which no descriptor may be queued or pending. The run made
9,942 and 7,774 commits, 1,224 and 865 aborts that hit, 1,092 aborts of
occasions in processing, 110 bus errors, 767 context resets and 489 drops,
with every assertion passing and nothing left after the drain.

The plan items from the correlator to the detector are proved in two parts.
``shift_plan_items`` proves the item protocol of ``lnt_shift_plan`` to depth 27
(one occasion at a time, its tag, the order of the items, no gap from the
hand-over of the last root plan to the PLAN_END, a stalled item held, a flush
clearing the items, no item before the fifth cycle after a start). Depth 27
only reaches the first PLAN_ROOT of a root with zones, so the PLAN_ZONE items
of a full plan are checked in simulation only. ``plan_chan_drain``,
``plan_chan_owner`` and ``plan_chan_drop`` prove ``lnt_det_plan`` against a
planner that keeps that protocol, with 2 job slots, 2 tag bits and the
correlator, sequencer and detector jobs as free environments under the
assumptions written out in ``dv/formal/fv_lnt_plan_chan.sv``, to depth 17, and
all three pass. Every item of an aborted occasion is dropped in each cycle
after the abort that has no flush, so the planner leaves the rest of an aborted
plan (at most 20 items) within 20 cycles plus one per later flush, no item is
taken by a job other than that of its own occasion, and only items of aborted
occasions are dropped. The 20-cycle counter itself is only reached in
simulation, because depth 17 is shorter than the bound.

``plan_chan_drop`` found a defect at step 12, which is fixed. The plan store
kept the last aborted tag until it took an item and dropped every item of that
tag while no job accumulated, so with the detector queue full of jobs past
accumulation (a full report ring, for instance) the plan of a restricted
occasion that reused the tag was dropped before its job entered, and the job
then waited for a PLAN_END that never came. The detector dropped transforms by
the same rule. The plan store now forgets the tag once a later job enters the
slot of the aborted job. ``det_rs_flush_reuse`` (plan items) and
``det_flush_reuse`` (transforms) reproduce the two cases in the detector unit
test, with the expected reports from the model, and hang on the RTL before the
fix.

The detector later held the transforms of that tag while a job waited at its
input, and so an occasion that reused the tag behind four occasions without
transforms and a full ring took the leftovers of the aborted occasion into its
profile. Transforms now carry the sequence number of their occasion, and while
no job accumulates the detector drops every beat of a job that has already
entered (``doc/design.rst`` section 3.4). ``det_flush_held`` builds that case,
and ``det_flush_enter`` the case in which the leftovers come out after the
later occasion has entered. Both failed on the RTL before this change, the
first with a wrong report and the second on the exponent assertion of the
accumulator input, and both now also check that no leftover waits at the
detector input. The transform rule of ``lnt_det`` is checked by these tests and
its assertions only and is in no proof.

11.4 Detection Timing in Beam Mode
----------------------------------

``make detection`` misses its timing rule in beam mode after two attempts. On
the RTL of commits f92df7c and fef560d one of 439 detections of the 64-port
occasions (shard 16_03, occasion 73, preamble 54) is placed at sample 612 by
the block and at 1,168 by the float model, because its two largest peaks lie
within 0.12% of each other and the rounding of the beam accumulation decides
between them. Beam mode agrees on 99.826% of decisions and times 761 of 762
detections within one sample, and the block equals the bit-accurate model word
for word (section 4.2). The first attempt, with half-up rounding in
``doc/interface.rst`` section 2.5, missed 3 of 744. Rounding to odd was tried
in the model alone and made the agreement worse on further seeds, so it was not
taken.

11.5 Beam Front End
-------------------

The report header has one free bit, which holds the weight set of a beam-mode
occasion, so the port count is not repeated in the report
(``doc/interface.rst`` section 6). Software takes it from its own descriptor
through the sequence number.

With IRC bypass or in fallback, the whitened word exponent of a beam whose
stream exponent is 24 wraps modulo 32 (``doc/interface.rst`` section 2.5), and
such a beam loses the words that wrap. Only 64 ports at TUSER exponent 15, at
full scale and in phase under full-scale weights reach 24.
``top_beam_exp_wrap_*`` sends such occasions with the bypass, in fallback
(equal beams, LOAD and RETRY_LOAD of zero) and with IRC on, and every report
equals the bit-accurate model. The test found that the model wrapped only the
exponent field of the report header and not the word exponents, so the
correlator input differed from the RTL, and the model was corrected to the
specification.

``beam_step`` drives the accumulate step at exponent differences from -15 to
+23 and reaches a word exponent of 24, not -24 to +24, because a TUSER exponent
is at most 15 and a word exponent at least 0, so no legal traffic gives a
difference below -15.

The TIMEOUT rule of beam mode counts the cycles with TREADY high and TVALID
low, and the specification does not fix the TREADY pattern of beam mode cycle
by cycle. The bit-accurate model bounds the gap that never times out and the
gap that always does (``beam_gap_bounds``), and ``top_beam_timeout_*`` uses
gaps outside the band between them.

After a beam-mode occasion is dropped, the rest of its packet is discarded at
the beam-mode rate of one beat per two cycles, not at one beat per cycle.

11.6 Weight Locks
-----------------

The weight lock, the refusal of a write to a locked set and a weight write
straight after a push are checked at the top level (``top_beam_rewrite_*``,
``top_beam_lock_release_*``), in the unit test of the register file
(``regs_lock_large``, ``regs_lock_small``), which connects ``lnt_regs`` to
``lnt_beam_weights`` with its row load port idle and drives the lock of each
set itself, and in ``desc_q_*``, which checks the lock from a push to the last
commit of the set. The release cycle after a write response, an abort or a
drop is checked at the top level only. The unit test of ``lnt_beam`` does not
check the lock.

``top_beam_lock_release_*`` sweeps a write to the locked set over the cycles
around each release and judges every write against the release cycle, or
for a TIMEOUT and another drop the release range, of the table in section 4.3
of ``doc/interface.rst``. A write set up in the release cycle, or in the first
cycle of the range, must get PSLVERR and one set up in the cycle after it, or
after the last cycle of the range, must complete without it (section 5.6),
and a sweep without a write in both cycles fails. The table
ties a commit to RING_PROD, so its release is the last cycle in which a read of
RING_PROD set up in that cycle returns the old index. WSTATUS.LOCK must be last
read as set in the release cycle, and PUSH_RESULT must show a refusal from the
third cycle after the push's setup phase (section 3.2). The test judges every
sweep and fails at the end of the run when one of them disagrees, so that each
sweep prints its last refused and first accepted write.

The sweeps cover a commit, a refused push, an abort of a waiting occasion, of
an occasion in processing (issued 100 to 1,000 cycles after its last beat) and
of an open packet with the source held inside a row, and every drop status
that a beam-mode occasion can get: MISSING_DATA, ROW_RANGE, ROW_LENGTH (a row
change inside a row and TLAST inside a row), ROW_DUP, OVERRUN, ROWS_MISSING,
TRUNCATED and TIMEOUT. A drop is timed from the accepted beat that decides it,
which is the first beat of the next packet for MISSING_DATA and TRUNCATED, and
a timeout from the cycle in which the count of cycles with TREADY high and
TVALID low reaches TIMEOUT at the ports, that is the TIMEOUT-th such cycle. The
measured release cycles of both builds are given in the following table, each
counted from the reference of its event.

================== ============================== ========
Event              Reference                      Release
================== ============================== ========
Refused push       Setup phase of the push        2
Commit             Last write response            1
Abort              Setup phase of the abort       3
MISSING_DATA drop  Deciding beat                  5
TIMEOUT drop       TIMEOUT-th idle cycle          6
Other drop         Deciding beat                  13
================== ============================== ========

The ranges of section 4.3 for a TIMEOUT drop (4 to 16 cycles) and for another
drop (5 to 18 cycles) come from a sweep of 20,579 beam-mode drops in both
builds, 14 port and beam configurations from 2 ports and 1 beam to 64 ports
and 16 beams, LRA 139 and 839, every drop kind at many beat positions with
source gaps of 0 to 20 cycles, and TIMEOUT 1 to 30. Each drop read the lock
in every cycle and made one timed WDATA write, and all writes agreed with the
lock. The releases lay from 5 to 16 cycles after the deciding beat and from 4
to 15 cycles after the count reached TIMEOUT. The upper ends 18 and 16 are
from an earlier run of the sweep with WDATA reads around the drop (small
build, 4 ports and 4 beams only). ``top_beam_lock_wait_*`` sweeps a write
around the release of a packet whose first beat waits in the input register
behind a packet that ended without TLAST while the count reaches TIMEOUT
(TIMEOUT 1 to 20), where the range ends at the twenty-first cycle. The
releases of about 750 such predecessors, measured by a probe kept outside the
tree, lay at most 19 cycles after the count reached TIMEOUT behind a cut beam
packet, 16 behind a dropped one and 12 behind a cut direct packet, and 21 is
the bound that the 18-cycle drain and the start and result steps of the RTL
give. A drop whose result finds the queue toward the detector full keeps its
lock past its range. In ``top_beam_lock_wait_*`` a fifth drop behind an
occasion in processing was released about 30,000 cycles late, before the
commits from about 134,230 that bound it (interface 4.3). Three
configurations stopped at the testbench watchdog after 1,068 to 1,195 of
their about 1,400 drops, and the finished drops are counted. The sweep
scripts were run outside the tree and are not kept.

ROW_RANGE is swept by port index only and TIMEOUT at a value of 8 only, where
the count reaches TIMEOUT nine cycles after the last beat. A refused push is
swept on the release side only, because the only locked cycle before its
release is the push's own access phase.

``top_beam_lock_abort_*`` (``beam_lock_abort.json``) holds the first beat of
a beam-mode packet of 16 ports and 2 beams with TIMEOUT 8, and releases it so
that the access phase of the abort of its occasion falls from three cycles
before to three cycles after the judging cycle, which is the cycle after the
beat is accepted. The testbench measures the cycle in which the beat is taken
and files each occasion under the offset it measured. The beat is followed by
a gap of 0, 1, 2, 7 or 8 cycles with TREADY high and TVALID low, and then by
the rest of the packet. For each of the 35 pairs of offset and gap a WDATA
write is swept from the second to the sixth cycle after the setup phase of
the abort and judged against the abort row of section 4.3. In both builds
every pair was released in the third cycle after the setup phase. With the
access phase in or before the judging cycle TREADY falls during the gap, so
the gaps of 7 and 8 end at their bound of 30 and 32 cycles with 3 to 6 cycles
of TREADY high. The count therefore reaches 7 and 8 only when the abort comes
after the judging cycle. The test does not read ``DISCARDS``, so it does not
show whether the block matched the beat before the abort.

``top_beam_lock_release_pair_small`` pushes two beam occasions on the same set
ahead of a direct one and sends only the direct packet, whose first beat
completes both as MISSING_DATA, so the set is released in the sixth cycle after
that beat, with the second of them. It keeps its own case file
(``beam_lock_release_pair.json``) and runs in the small build only, where the
sweep takes about 2 s of simulation.

11.7 Gate-Level Simulation
--------------------------

``make gls-smoke`` uses the project's nonblocking models of the two flip-flop
cells of the netlist (``DFFHQx4_ASAP7_75t_R``, ``DFFASRHQNx1_ASAP7_75t_R``, in
``dv/gls/``) and the platform models of every other cell. Verilator builds the
platform's sequential primitive as a blocking assignment, which races between a
flop on ``clk_i`` and a flop behind a clock gate. ``make gls-reset`` uses the
platform models throughout.

``make gls-reset`` needs about 9.3 GB, all in the Icarus elaboration of the
netlist, so it is run alone or where 10 GB are free.

11.8 Architecture
-----------------

The ``lnt_ifft`` delay lines hold 1,788 words per lane (1,020 in the feedback
lines and 768 in the output reorder lines), not the 1,024 planned, because each
output beat carries four adjacent bins.

The correlation of the budget case takes 24,602 cycles against the 24,600
planned for that phase (``corr_large``). The occasion latency targets, which
include it, are met with a wide margin.

With fewer streams than the build, the covariance accumulator uses half of its
lanes per vector pair, so its time scales with the stream count rather than
staying fixed.

A restricted-set occasion releases its buffer half only when its walk has
ended, so skipped roots at the end of the list delay the release by their
preparation, up to 274 cycles each (``doc/interface.rst`` sections 7.11.4 and
8), and the correlator starts the next occasion only once the detector has
taken every plan item of the current one.

Counted without blank and comment lines and with their assertions,
``lnt_prach_top`` has about 900 lines (mostly unit instances), ``lnt_desc_q``
about 780, ``lnt_seq`` and ``lnt_det`` about 690, ``lnt_ingress`` about 635 and
``lnt_regs`` about 610, past the 600 at which a module is split. ``lnt_det``,
``lnt_corr``, ``lnt_cov``, ``lnt_ingress``, ``lnt_regs``, ``lnt_seq`` and
``lnt_chol`` were split into blocks (``lnt_det_noise``, ``lnt_det_report``,
``lnt_det_zone``, ``lnt_det_metric``, ``lnt_corr_walk``, ``lnt_cov_read``,
``lnt_ingress_slice``, ``lnt_ingress_queue``, ``lnt_ingress_store``,
``lnt_ingress_row``, ``lnt_ingress_beam``, ``lnt_regs_cmd``, ``lnt_regs_irq``,
``lnt_regs_weight``, ``lnt_seq_pair``, ``lnt_seq_job``, ``lnt_chol_column``,
``lnt_chol_stream``), and the zone table and threshold pass of both detector
scans are one block, ``lnt_det_zone``. After the split ``lnt_regs`` had about
525 lines, ``lnt_seq`` about 535 and ``lnt_chol`` about 400, and the cell
contexts and the repairs of section 3.3 have since grown ``lnt_desc_q``,
``lnt_det``, ``lnt_ingress``, ``lnt_regs`` and ``lnt_seq`` past 600 with no
further split. The splits of ``lnt_ingress``, ``lnt_regs``, ``lnt_seq`` and
``lnt_chol`` were compared with the unsplit modules by Yosys (``equiv_simple``
and ``equiv_induct`` after flattening, at 4 and 16 streams) outside the
project's targets, and no script or log of that check is kept in the
repository.

11.9 Covariance Sources and Restricted Sets
-------------------------------------------

The preamble-free covariance source has the limits stated in section 9 of the
interface specification, and ``make gain`` shows their size. It is blind to a
neighbour-cell preamble of another root and to interference on interior
resource blocks only (cases c and d, where its false alarm of 55 to 92% is
close to the IRC bypass), and with a strong user 20 to 30 dB above a weak one
it finds the weak user far more often than the sequence source but has no LOAD
with at most 10% false alarm, because the strong user's correlation sidelobes
and its frequency-error ghosts pass the whitening. The study covers 16 streams
only.

The restricted sets have the limits stated in section 10 of the interface
specification, and ``make doppler`` shows their size: summing 3 or 5 bins costs
detection at small offsets with few streams and symbols (85% and 74% at 4
streams and one symbol against 91% for the unrestricted set), detection drops
beyond about 1.25 spacings for type A and 2.25 for type B, and a THRESHOLD must
be chosen per set, stream count and symbol count from the THRESHOLD table of
section 5.2. With a rank-one interferer 20 dB above the noise, LOAD 64 gives
0.60% to 2.25% of false alarms per zone on interferer-only occasions. The study
now takes its LOAD by the rule of section 5.2, which gives LOAD 4 for every
shape with 0.05% to 0.15% (``make doppler``, interferer part run alone with 100
occasions per cell), so even the lightest LOAD of the list leaves some sets up
to 0.15% against the 0.1% of the THRESHOLD table. 16 streams with 4 symbols is
not in the study, because the FIT rule refuses it.

Exact ties of the restricted scan are stimulated at a detected peak, with the
bit-accurate model reporting each tie (``Tie`` records of
``detect_root_restricted``) and the stimulus refused unless every planned kind
was met. ``det_rs_tie`` and ``det_small_rs_tie`` feed crafted profiles:
combined-metric ties at distances 1, 2 and 3 inside one group of four zone
bins, counted from the zone start and by transform word, and across groups, in
both sets, and ghost-term ties of every pair of 0, -1, +1, -2 and +2, two
triples, one set of four and all five. ``top_rs_tie_large`` and
``top_rs_tie_small`` send ten one-stream occasions whose only samples, of a few
units, sit at sequence subcarriers 0, 256, 512 and 768, so the profile has
period 4 and few values. They meet 25 kinds of tie, every metric tie inside a
group of four and every pair of ghost terms of both sets, and print each tie.

Row m071 of the mutant table turns the within-group comparison of
``lnt_det_metric`` from ``>`` into ``>=``, and ``det_rs_tie`` kills it. Rows
m090 and m091, placed by hand on the ghost-term comparison of ``lnt_det_rscan``
as m071 was, change the ghost-term order. Row m090 turns the comparison from
``>`` into ``>=``, so the last of equal terms wins, and row m091 keeps term 0
first but lets the later of two equal side terms win (order 0, +2, -2, +1, -1).
``det_rs_tie`` kills m090 and ``det_small_rs_tie`` kills m091, and in a run
outside the table each of ``det_rs_tie``, ``det_small_rs_tie`` and
``top_rs_tie_small`` killed both.

11.10 Test Independence
-----------------------

The tests of the cell contexts have the following limits. With
``NUM_CONTEXTS`` = 4 every value of the two-bit context field of TUSER names a
context, so the discard of a packet of an unknown context is reached at the
top level only by ``top_ctx_unknown_small``, built with 2 contexts. The
access to a context in the first cycle after its reset ends is exact only in
``top_ctx_edge_*``; the other reset tests access the context as soon as a
STATUS poll sees ``RESETTING`` low, which is the first or the second cycle
after the fall. Where rings wait, the writer's service rule is judged only
outside two cycles of a consumer index write and for reports whose order is
fixed by the model (``top_ctx_wait_*``). The resets of
``top_ctx_reset_*`` and ``top_ctx_equal_tags_*`` that aim at a processing phase
land at times estimated from the phase times of section 8 of the interface
specification. The expected values of the unit tests of the register pages,
the descriptor pool and the report writer are coded from the specification by
the designers of those units, and the same rules are checked at the top level
against the bit-accurate model, which was written from the specification
alone.


Item 15 of ``doc/design_review.rst`` (a second occasion's start overwriting the
retry loading that the first still needs) is exercised by
``top_retry_overlap_large`` and ``top_retry_overlap_small``. The first occasion
has two identical streams and LOAD 0, so its first attempt fails, and the
second occasion, with other loadings, shape and staging values written after
its push, ends its packet at 16 offsets around the first occasion's retry and
once in its fallback. The retry window is taken from the phase times of the
bit-accurate model, not observed in the design, and 9 of the 17 offsets fall
inside it in both builds. Every report equals the model's.

``top_power_*`` looks inside the design for the domain enables, since the
enables are not visible at the ports.

The expected values of the ingress unit test (``ingress_*``) come from the
testbench's own model, and those of the push checks in ``desc_q_*`` from the
rule of the specification coded in the testbench, both written and extended for
the preamble-free source together with the RTL, so they are not independent of
it. The same storage and push rules are checked against the bit-accurate model,
written apart from the RTL, in ``top_free_guard_*``, ``top_sweep_free_*`` and
``top_errors_*``, and the push checks of the restricted sets in
``regs_cs_set_*`` take their expected reasons from the bit-accurate model.

12 Checks Not Run
=================

The following checks were not run on the logic of this release (commit
3d4aad4), or not run at all. ``make synth-small``, ``make synth-large``,
``make gls``, ``make detection``, ``make budget`` and the layouts of
``lnt_desc_q`` and ``lnt_seq`` were last run on the RTL before the repairs
after commit e2e41ee.

- No netlist of the large build was simulated.
- ``make pnr`` was not run whole. The units that the repairs change were laid
  out one at a time (section 8). The other layout rows of section 8 are runs
  on earlier RTL, ``lnt_comb`` and ``lnt_occ_buf`` miss layout (section 11.2),
  no unit was laid out at the size of the large build, and no layout of the
  linked design exists, so hold between units is judged only with estimated
  clock latencies (``make hold-units``, section 11.2), where it misses.
- ``make formal-resets`` and ``make formal-deep`` run outside CI. Their last
  passes are on commits 2fbcb26 and d549e56 (section 9).
- ``make gain``, ``make doppler`` and ``make beam`` use the float model only
  and were not run again. ``make doppler`` was run again for its interferer
  part only, with 100 occasions per cell.
- No ``.ci/run`` was made on two cores with the cell contexts.
