=============================
Lunette-PRACH Design Review
=============================

1 Method
========

The plan was reviewed before design work against the requirements and the
plan alone. Concrete cases were worked through it, its budgets were
recomputed, and only faults that could be shown with a failing case were
kept. A second pass over the plan and the requirements added the cases of
section 3.
Every case is listed with its severity, the fix taken into the specification
or the design, and the test or run that exercises it. A test named here is in
``dv/tests.list`` and runs in ``make test`` unless the entry says otherwise.

2 First Review
==============

The cases of the first review are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 40 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Two B4 occasions of a slot end together. Processed strictly one after the other, the second is reported 139,280 cycles after its last sample, over the 106,000 limit
     - critical
     - Two occasions in processing, one per half, units in order, two correlator lanes in the large build
     - top_pair_latency_*
   * - 2
     - Ring full, occasion N past its last correlator read with its half reused by N+2, then abort of N frees N+2's half
     - critical
     - One owner record per half with the occasion, release only by the owner for that occasion, ownership assertion
     - top_abort_*, top_abort_full_*, owner assertions of lnt_occ_buf, make formal
   * - 3
     - Abort of an occasion with no beat yet swallows the next packet by discarding to TLAST
     - major
     - Discard only while the aborted packet is open, otherwise remove the descriptor from the waiting list
     - top_errors_*
   * - 4
     - DECERR on the ring leaves reset as the only way out, and stale responses can complete the next report after a reset
     - major
     - Drain all responses, keep the report, halt, rewrite the report on resume, interconnect reset with the block
     - top_bus_error_*, top_ring_size_*, rpt
   * - 5
     - With 16 descriptors queued, writing the next root list overwrites the list of the running occasion
     - major
     - 16 + NUM_CONTEXTS root slots in lnt_desc_q, one staging slot per context handed over at push
     - make formal (desc_q)
   * - 6
     - A factor reused in Q1.15 in later columns gives -25 to -40 dB whitened EVM at condition numbers near 10^4
     - critical
     - Working factor with 24 fractional bits, Q1.15 only in the copy for the whitener, whitened values scaled by the running largest reciprocal exponent
     - chol_*, white_accuracy
   * - 7
     - Always-on and idle-enabled flip-flops give 87% to 92% gated against the 95% target
     - major
     - Ingress woken by TVALID, register bank clocked on writes, one cycle counter with per-domain accumulators
     - top_power_*, make power-ffs
   * - 8
     - 2,000 B4 occasions at 16 streams need about 159 million simulated cycles
     - major
     - Detection set as a mix of formats, sharded
     - make detection
   * - 9
     - Whitening with one vector per lane stalls on the MAC latency
     - major
     - Two vectors interleaved per lane
     - white_large (cycles printed, not judged), top_pair_latency_* (latency judged)
   * - 10
     - With kbar = 2, beats hold samples of two resource blocks
     - major
     - Rows aligned to resource blocks, kbar in the descriptor
     - ingress_*, top_sweep_*
   * - 11
     - The unused lane of a row's last word raises the noise floor
     - major
     - Every unit selects the sequence subcarriers and zeroes the rest
     - corr_*, top_corner_*, top_sweep_*
   * - 12
     - +32767 rounded to 15 bits wraps to -16384
     - major
     - Rounding saturates
     - ingress_*
   * - 13
     - Occasions sent in the other order lose the real data
     - major
     - Occasions must arrive in push order, stated as a requirement on the source, with defined behavior otherwise
     - top_errors_*

A name ending in ``_*`` is a pattern over the names of ``dv/tests.list`` and
stands for every test that it matches, which is most often the same test in
both builds. Case 2 is run with the packet of the next occasion following the
target's, and the target is aborted at six delays of 1 to 12,000 cycles after
its last beat (``top_abort_large``, ``top_abort_small``). In
``top_abort_full_*`` the ring is full, one report waits in the writer, and the
target is aborted after its correlation while the packets of the next two
occasions arrive, and again while the target is in its Cholesky retry. Case 4
also includes a resume that is refused because the new ring would cross the
top of the address space, and case 18 includes ``RING_SIZE`` writes below 66
with the ring disabled, while the writer is halted and while it runs
(``top_ring_size_*``). The tag check at push that case 19 relies on is run
against waiting, open, processed and writer-held occasions in
``top_dup_tag_*``. Case 7 is checked in simulation, where every domain enable
must be off while the block is idle, and the flop count behind each enable
comes from ``make power-ffs``. Case 2 also has unbounded proofs in ``make
formal`` (``occ_buf``): a half changes owner only through a claim, handover or
release that names its occasion, and only its owner writes it.

3 Second Review
===============

The cases of the second review are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 40 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 14
     - A comb-2 interferer on the odd subcarriers is absent from a covariance taken over the even subcarriers only
     - major
     - Covariance over every sequence subcarrier, budget 14,400 cycles
     - make detection, cov_* (cycles printed, not judged), top_pair_latency_*
   * - 15
     - The start of the second occasion copies new shadow values over the active set while the first still needs its retry loading
     - major
     - Configuration sampled at push and carried with the occasion
     - top_corner_*, top_retry_overlap_* (second packet ending at 16 offsets around the first occasion's retry and once in its fallback, other staging values written after the second push)
   * - 16
     - One packet with a corrupted tag completes every queued descriptor as missing and discards the good packets
     - major
     - Only a tag that matches a waiting descriptor skips older ones, an unmatched packet is discarded alone
     - top_errors_*, ingress_*
   * - 17
     - A lost TLAST after a dropped packet makes the ingress discard the next good packet
     - major
     - Discard ends at TLAST or at the first beat with another tag
     - top_errors_*, ingress_*
   * - 18
     - A ring smaller than one report deadlocks the block
     - major
     - Minimum ring of 66 records, enabling a smaller ring is refused with RING_CFG
     - regs_*, top_regs_*, top_ring_size_*
   * - 19
     - An abort that arrives just after the target's report started aborts the next occasion instead
     - major
     - The abort carries the tag and acts only on a match, otherwise ABORT_MISS
     - top_errors_*, top_abort_*, top_dup_tag_*, top_soak_control_large, top_soak_control_small and top_soak_control_reset_small (abort_race episodes)

4 Interference-Only Covariance Review
=====================================

The plan for the preamble-free covariance source was reviewed before its
specification was written, from the requirements, the plan and the interface
specification of release 1.0. The cases are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 40 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 20
     - Guard parts above 16,383 beside sequence parts within range are stored saturated, a guard-only word is never shifted, and a guard-only resource block hotter than every sequence block (RB 71 at kbar 7 for LRA 839) never enters the stream exponent, because the release rule decides fit and exponent over sequence subcarriers only
     - critical
     - With the preamble-free source the fit is decided over all eight parts of every word and the stream exponent over every word of the row. The sequence source keeps the release rule
     - ingress_*, cov_free_*, top_free_guard_*, top_sweep_free_*
   * - 21
     - The edge bins miss in-band interference. A neighbour-cell preamble of another root and neighbour PUSCH on interior resource blocks are absent from the estimate, and own-cell PUSCH next to the allocation is over-weighted, so a stimulus of wideband interferers alone would hide all three
     - critical
     - Limits stated in the specification. The study and the detection set include the three cases, and every report carries an occasion noise figure in both sources
     - make gain (cases b, c, d), make detection (agreement per source), det_noise_figure, top_free_*
   * - 22
     - At 1.25 kHz spacing a frequency error of 0.1 ppm at 2 GHz leaks about -13 dB of a preamble into the nearest free bin, so a strong user still suppresses itself, and the stimulus had no frequency error
     - major
     - Every preamble of the study and of the preamble-free detection occasions carries 0.1 ppm at 2 GHz plus Doppler, and the figures are given per LRA and spacing
     - make gain (LRA 839 at 1.25 kHz, case e)
   * - 23
     - Stale plan text described the covariance over even subcarriers at 7,200 cycles, so "bit for bit" would have been read against the wrong rule
     - minor
     - The plan was corrected, and the sequence source is the behaviour of release 1.0
     - every test of the sequence source, with reports equal to the model, and cov_large (cycle count printed, not judged)

5 Doppler-Tolerant Correlation Review
=====================================

The plan for the restricted cyclic-shift sets was reviewed before their
specification was written, from the requirements, the plan and the interface
specification with the preamble-free source. The cases were worked at LRA
839 and N = 1024. The ghost arithmetic, the disjointness of the
restricted-set positions, alternating sets and the preamble-free source with
a restricted set were found sound. The cases are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 40 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 24
     - Format 1 at 16 streams, SYMBOLS 2, NCOH 2, type B, user at 1.5 spacings: the two coherently combined symbols cancel and the user is missed. The loss is cos^2(pi e), 10 dB or more within 0.1 of any half spacing
     - critical
     - A restricted set with NCOH above 1 is refused at push (reason 13), and the symbols add in power in the profile
     - regs_cs_set_* (NCOH 1 and 2 for each set), make doppler (1, 2 and 4 symbols), top_rs_ncoh_* (1.5 spacings with 2 symbols)
   * - 25
     - u = 370 (du = 161), type B: one rounded ghost offset g = 197 gives 2g = 394 against 393.001, so a user at 1.8 to 2 spacings is timed 1.2 samples off
     - critical
     - Each ghost offset is rounded on its own, and the timing is taken from the bin of the largest term less its exact offset
     - model_accuracy (ghost offsets against exact fractions, timing of every ghost term within half a sample), det_quot, det_rs_boundary, top_rs_half_*, top_rs_offsets_*, make detection (timing per set)
   * - 26
     - 1 stream, 1 symbol, THRESHOLD chosen for 1e-3 per bin: scaling the floor by the term count gives 2.4e-7 (type A) and 6.7e-11 (type B), and a user whose energy stays in one term needs 4.3 or 6.5 dB more, so the plan's claim that the false-alarm rate was kept did not hold
     - major
     - Claim dropped. The specification states the statistic, and the float model prints a THRESHOLD table per set, stream count and symbol count for a stated false-alarm rate
     - make doppler (THRESHOLD table and false alarms of noise-only occasions at its THRESHOLD, per set)
   * - 27
     - LRA 839, type B, NCS 137, ROOTS 1, u = 344 (du = 100): the root has no shift and is skipped, so no correlator read releases the buffer half and no report is written, and TREADY stays low for good
     - critical
     - The correlation phase ends when PREAMBLES are placed or the list is walked, the half is released then, and an occasion without a correlated root gets a header-only OK report in its turn
     - corr_large, corr_small (walks without a correlated root and with trailing skipped roots), det_rs_no_root, flow_smoke_*, top_rs_skip_* (each followed by a queued occasion)
   * - 28
     - u = 370 (q = 161) and u = 469 (q = 678) share du and plan, but a +1 spacing offset moves their peaks by +q, so the ghost position of the same offset had opposite signs
     - minor
     - The planner passes the sign s, and the record gives s x k
     - model_accuracy (a whole-spacing offset at every term for both signs), top_rs_sign_* (both roots at +1 and -1 spacing)
   * - 29
     - NCS 1, type A, du = 400: 205 zones in one root, beyond the zone limit of 127 set by SHIFTS
     - minor
     - A restricted set with NCS below 15 is refused at push, so a root has at most 18 zones
     - regs_cs_set_* (NCS 14, 15 and 16), plan_exhaustive, model_accuracy (zone counts for every NCS of 15 to 839)
   * - 30
     - 1 stream, 1 symbol: the correlation of a root is one 256-cycle transform, while the scan needs two passes over the profile plus the combining reads, so the plan undercounted the time per root by 2 to 5 times
     - minor
     - The time per root is the larger of correlation and scan, and the combined metric is formed on zone bins only
     - det_rs_time, top_rs_time_one_*, top_rs_time_full_*

The root u = 0 has no inverse. A root write of 0 is refused with PSLVERR,
as the interface specification already stated, and ``regs_*`` and
``top_errors_*`` check the refusal.

6 Beam-Domain Front End Review
==============================

The plan for the beam-domain front end was reviewed before its specification
was written, from the requirements, the plan and the interface specification
with the restricted sets. The beat count and accepted rate of the B4 pair
at 64 ports, its latency and sustained rate, the bank placement of beam rows
at 4, 8 and 16 beams, the read-after-write distance, the multiplier count
against the clock and the weight memory sizes were recomputed and found
sound. The cases are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 40 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 31
     - B4 beam packet: the ingress domain, and with it the beam datapath, stops at TLAST while the last read-modify-write is in flight, so the last words never land, the half is never handed over and the queue stalls. A clearing sweep of the weight memory after reset had no clock enable at all
     - critical
     - The ingress and beam domains stay enabled until the pipeline is empty. The sweep is replaced by one written flag per set and port, and an unwritten port reads as zero
     - top_beam_gates_* (clock gates active, packet ending at TLAST with no traffic after it), top_beam_after_reset_*
   * - 32
     - Host rewrites a weight set between occasions: a domain enabled per weight access clocked the whole read-modify-write datapath at the moment the power figure is sampled, about 2,000 flip-flops of the small build
     - major
     - The weight address, staging, written and ready flags and the memory ports form a small domain of their own. The beam datapath is clocked only from a matched beam packet until it drains
     - top_power_beam_* (sampled during a weight rewrite, both builds)
   * - 33
     - Symbol 0, first row port 5 at exponent 2 stored at word exponent 4, then port 6 at exponent 9: a product aligned down to the stored exponent needs 22 bits, one right shift does not fit and every beam word of that block saturates. Rows in any order make this ordinary
     - critical
     - Both sides are brought to the larger exponent, only the smaller is rounded, and the fit step takes as many shifts as needed. The exponent bound is 24
     - beam_step (every exponent difference that legal traffic gives, -15 to +23), beam_order, top_beam_order_* (random row order, port exponents 0 to 15)
   * - 34
     - TIMEOUT 2 with a source that never pauses: beam mode holds TREADY low every other cycle and at row starts, so a well-formed packet was dropped with TIMEOUT
     - minor
     - In beam mode TIMEOUT counts only cycles with TREADY high and TVALID low
     - top_beam_timeout_* (TIMEOUT 1 and 2 with no pause, and a real gap)
   * - 35
     - A weight write whose setup phase follows a push's access phase is decoded before the push is accepted and changes a set the new occasion uses, and a push made during a rewrite used a half-written set
     - minor
     - A set is locked from the access phase of a push naming it, whatever its outcome, and a push needs the set's ready bit, which every weight write clears
     - top_beam_rewrite_* (push and weight write with no idle cycle, lock refusals), top_beam_notready_*, top_beam_lock_release_* (writes in every cycle around each release, after a commit, a refused push, an abort of a waiting, open or processing occasion and every drop status), top_beam_lock_abort_* (an abort from three cycles before to three after the judging cycle of a first beat, followed by a gap), regs_lock_* (unit test with the weight block: refusal under a lock driven by the testbench and the lock of a beam push), desc_q_* (lock from push to the last commit)
   * - 36
     - A weight write in the first cycles after reset was overwritten by the clearing sweep
     - minor
     - Removed with the sweep (case 31)
     - beam_weights and top_beam_after_reset_* (write and read back in the first cycle after reset)

7 Multi-Cell Contexts Review
============================

The plan for the multi-cell contexts was reviewed before its specification was
written, from the requirements, the whole plan and the interface specification
with the beam front end. The cases are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 40 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 37
     - Contexts 0 and 1 both queue tag 5, one in correlation in half 0 and one waiting for its covariance in half 1. An abort or reset of context 0 flushes tag 5 in every unit, so the occasion of context 1 is lost without a report and its later reports wait for ever, or half 1 is released unread and the next packet overwrites it
     - critical
     - Inside the block an occasion is identified by its queue entry: unit flushes, owner records of the halves, report store and weight locks carry the entry, and abort and context reset flush by it. Tags are only the host's names
     - top_ctx_equal_tags_* (equal tags in both halves, abort and context reset of one context in every phase, the other's reports equal to the model's), top_ctx_stale_held_* (an entry freed by a context reset and pushed again while a result of its old occasion is still in the ingress, aborted or in beam mode), top_ctx_stale_skip_* (the same entry skipped as MISSING_DATA), top_ctx_pending_reuse_* and top_ctx_pending_sweep_* (a slot killed after its correlator start and then emptied by a context reset leaves nothing that aborts the next occasion of its entry), top_ctx_plan_reuse_* and det_reset_plan_rest (plan items of a reused entry while the ended occasion's job is still in the detector), top_ctx_reuse_other_* (another context's push and packets beside an entry held by a reset context's result), top_ctx_reuse_flush_* (abort of a reused entry's occasion behind three flushes), top_ctx_beam_drain_* (context reset while a dropped beam packet drains beside another context's discarded beat), ownership assertions of lnt_occ_buf on the entry, make formal
   * - 38
     - The ring of context 1 is full, halted after DECERR or disabled after a reset, and its reports are 65 records long. Two of its pairs fill a report buffer of four reports, the detector stalls, and the processing and stream of context 0 stop until the software of context 1 acts
     - major
     - The report store holds one report of the longest length for every queue entry, so the detector never waits for a ring, and a stuck ring holds only its own context's entries, which its quota bounds
     - top_ctx_ring_stuck_* (long reports of context 1 held by a full, halted and disabled ring while context 0 keeps its latency over several slots), top_ctx_wait_* (the writer's service rule judged at the ports while rings wait), top_ctx_coll_order_*
   * - 39
     - Quotas in each context's own page with a reset value of 16 reserve nothing: the software of context 1 queues 16 descriptors that never match, and every push of context 0 is refused with QUEUE_FULL
     - major
     - Quotas sit in the global page, reset to 16 / NUM_CONTEXTS, and a write that makes them add up to more than 16 is refused with PSLVERR
     - top_ctx_quota_* (context 1 fills its quota with unmatched descriptors while context 0 pushes and is reported, quota write refusals), top_ctx_coll_quota_push_* and top_ctx_coll_commit_push_* (a quota write and a commit in the cycles around a push), regs_*
   * - 40
     - Shared slot: the fourth occasion gets a half only about 87,300 cycles into the slot and is reported about 150,500 cycles into it, 123,000 cycles after its last sample would have arrived at line rate. Measuring from the last accepted sample hides the wait in the source, and a beam-mode pair in a shared slot overruns the slot
     - major
     - The first pair keeps the 106,000-cycle figure, the second pair is measured from its line-rate last sample and stated, every report of a slot is committed within the slot, the TREADY holds are stated, and three pairs or a beam-mode pair in one slot are stated as not sustained
     - top_ctx_shared_* (two direct-mode contexts in one slot over four slots, latency of every occasion from its line-rate last sample, slot bound)
   * - 41
     - Context 0 is reset while its 65-record report has four bursts issued and WREADY is stalled after 24 beats. Its records are discarded and reused by a report of context 1, whose records are then sent into the ring of context 0. An SLVERR among the collected responses halts ring 0 with a report whose descriptor was discarded
     - major
     - A report with an issued burst keeps its records until its last data beat and last response. Responses of a context being reset set no status and keep no report, and the reset ends only after them
     - top_ctx_reset_* (reset with a report in mid-write under a stalled WREADY, and with an SLVERR response, memory contents and the ring of the other context checked), top_ctx_coll_commit_reset_* (reset in the cycles around a commit), top_ctx_edge_* (push and register write exactly in the first cycle after the reset ends and in the cycle before), regs_reset_events_small, rpt unit test
