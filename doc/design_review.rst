=============================
Lunette-PRACH Design Review
=============================

1 Method
========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it, recomputed
its budgets and reported only faults they could show with a failing case. A
second pass over the plan and the requirements added the cases of section 3.
Every case is listed with its severity, the fix taken into the specification
or the design, and the test or run that covers it. A test named here is in
``dv/tests.list`` and runs in ``make test`` unless the entry says otherwise.

2 First Review
==============

The cases of the first review are given in the following table.

== ============================================================ ======== ============================================================ ==========================
#  Failing case                                                 Severity Fix                                                          Test or run
== ============================================================ ======== ============================================================ ==========================
1  Two B4 occasions of a slot end together. Processed strictly  critical Two occasions in processing, one per half, units in order,    TEST_PAIR
   one after the other, the second is reported 139,280 cycles            two correlator lanes in the large build
   after its last sample, over the 106,000 limit
2  Ring full, occasion N past its last correlator read with its critical One owner record per half with the occasion, release only    TEST_ABORT_OWNER
   half reused by N+2, then abort of N frees N+2's half                  by the owner for that occasion, ownership assertion
3  Abort of an occasion with no beat yet swallows the next      major    Discard only while the aborted packet is open, otherwise     TEST_ABORT
   packet by discarding to TLAST                                         remove the descriptor from the waiting list
4  DECERR on the ring leaves reset as the only way out, and     major    Drain all responses, keep the report, halt, rewrite the      TEST_BUSERR
   stale responses can complete the next report after a reset            report on resume, interconnect reset with the block
5  With 16 descriptors queued, writing the next root list       major    Seventeen root slots with a staging slot handed over at push TEST_REGS
   overwrites the list of the running occasion
6  A factor reused in Q1.15 in later columns gives -25 to       critical Working factor with 24 fractional bits, Q1.15 only in the    TEST_CHOL_EVM
   -40 dB whitened EVM at condition numbers near 10^4                    copy for the whitener, whitened values scaled by the running
                                                                         largest reciprocal exponent
7  Always-on and idle-enabled flip-flops give 87% to 92% gated  major    Ingress woken by TVALID, register bank clocked on writes,    TEST_POWER
   against the 95% target                                                one cycle counter with per-domain accumulators
8  2,000 B4 occasions at 16 streams need about 159 million      major    Detection set as a mix of formats, sharded                   TEST_DETECT
   simulated cycles
9  Whitening with one vector per lane stalls on the MAC latency major    Two vectors interleaved per lane                             TEST_WHITE_CYCLES
10 With kbar = 2, beats hold samples of two resource blocks     major    Rows aligned to resource blocks, kbar in the descriptor      TEST_INGRESS
11 The unused lane of a row's last word raises the noise floor  major    Every unit selects the sequence subcarriers and zeroes the   TEST_GUARD
                                                                         rest
12 +32767 rounded to 15 bits wraps to -16384                    major    Rounding saturates                                           TEST_INGRESS
13 Occasions sent in the other order lose the real data         major    Occasions must arrive in push order, stated as a            TEST_SWAP
                                                                         requirement on the source, with defined behavior otherwise
== ============================================================ ======== ============================================================ ==========================

3 Second Review
===============

The cases of the second review are given in the following table.

== ============================================================ ======== ============================================================ ==========================
#  Failing case                                                 Severity Fix                                                          Test or run
== ============================================================ ======== ============================================================ ==========================
14 A comb-2 interferer on the odd subcarriers is absent from a  major    Covariance over every sequence subcarrier, budget 14,400     TEST_COMB2
   covariance taken over the even subcarriers only                       cycles
15 The start of the second occasion copies new shadow values    major    Configuration sampled at push and carried with the          TEST_CFG
   over the active set while the first still needs its retry             occasion
   loading
16 One packet with a corrupted tag completes every queued       major    Only a tag that matches a waiting descriptor skips older     TEST_TAG
   descriptor as missing and discards the good packets                   ones, an unmatched packet is discarded alone
17 A lost TLAST after a dropped packet makes the ingress        major    Discard ends at TLAST or at the first beat with another tag  TEST_TLAST
   discard the next good packet
18 A ring smaller than one report deadlocks the block           major    Minimum ring of 66 records, enabling a smaller ring is       TEST_RING
                                                                         refused with RING_CFG
19 An abort that arrives just after the target's report         major    The abort carries the tag and acts only on a match,          TEST_ABORT_MISS
   started aborts the next occasion instead                              otherwise ABORT_MISS
== ============================================================ ======== ============================================================ ==========================
