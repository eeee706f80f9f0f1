=========================
Lunette-PRACH Design
=========================

1 Overview
==========

Lunette-PRACH stores each PRACH occasion whole in one half of a ping-pong
occasion buffer and then runs a fixed sequence of phases on it: covariance,
Cholesky factorization, coherent combining with whitening, and, for every
root, correlation, inverse FFT and detection. The algorithm is the one of the
thesis on an ASIC accelerator for interference rejection combining in PRACH
(sections 3.1.1 to 3.1.3), with two departures that are
described in section 5. One report per occasion leaves through the report
writer into a ring in system memory. Between occasions every processing unit
has its clock gated.

The block runs on one clock of 425 MHz in the reference flow. The large build
has 16 receive streams and the small build 4. Both builds come from the same
RTL through the top-level parameter ``NUM_STREAMS``.

.. code-block:: text

     AXI4-Stream                                           APB4
         |                                                   |
   +-----v------+   +------------------+   +-------------+  +v-----------+
   | lnt_ingress|-->| lnt_occ_buf      |<--| lnt_seq     |<-| lnt_regs   |
   +------------+   | 2 halves x banks |   | phases      |  | lnt_desc_q |
                    +--+-----+-----+---+   +------+------+  +-----+------+
                       |     |     |              |               |
                 +-----v-+ +-v-----+--+  +--------v--+            |
                 |lnt_cov| |lnt_comb  |  | lnt_corr  |<- roots ---+
                 +---+---+ |lnt_white |  | lnt_zc    |
                     |     +----^-----+  +-----+-----+
                 +---v----+     |              |
                 |lnt_chol|-----+        +-----v-----+    +---------+   AXI4
                 +--------+  factor      | lnt_ifft  |--->| lnt_det |--> lnt_rpt -->
                                         +-----------+    +---------+

2 Units
=======

The units and their functions are listed in the following table. ``lnt_seq``
and ``lnt_pwr`` run on the ungated clock, as do the APB completer and
interrupt status of ``lnt_regs``, the queue pointers of ``lnt_desc_q`` and the
owner records of ``lnt_occ_buf``. The rest of every unit runs on a gated clock
of its domain.

==================== ====================================================================
Module               Function
==================== ====================================================================
lnt_ingress          AXI4-Stream sink, storage format per source, row and packet checks, tag matching per context, discards, beam-mode pacing and drain
lnt_beam             Weight sets, port staging and beam forming by read-modify-write of the ingress half
lnt_occ_buf          Two halves of ``NUM_STREAMS`` single-port banks, owner records by queue entry, row exponents
lnt_regs             APB4 completer, global page, one page per context, quotas, interrupt status and summary
lnt_desc_q           Descriptor pool of 16 entries with age order, per-context counts, tags, locks and staging root slots, 16 + ``NUM_CONTEXTS`` root-list slots, push checks, context reset
lnt_seq              Processing order, phase state per half, unit assignment, buffer half selects, abort per context, flushes by entry
lnt_cov              Lower triangle of the covariance from either source, normalization and loading
lnt_chol             Column Cholesky with one pipelined complex MAC, retry and fallback, column datapath in ``lnt_chol_column`` and factor stream in ``lnt_chol_stream``
lnt_comb             Coherent combining of ``NCOH`` symbols per group
lnt_white            Forward substitution of every combined vector, written back in place
lnt_zc               Frequency-domain Zadoff-Chu reference from u and LRA, shift distance of the root
lnt_shift_plan       Shift plan of the restricted sets per root, inside the correlator's domain
lnt_corr             Root walk, conjugate multiply, zero padding, one or two lanes
lnt_ifft             Radix-2^2 inverse FFT of 256 or 1024 points, four samples per lane and cycle
lnt_det              Power delay profile, zone peaks, combined metric of the restricted sets, noise floor, threshold, occasion noise figure, report records
lnt_rpt              Report store and AXI4 write manager into the ring of each context
lnt_pwr              Clock enables, clock gates and gated-cycle counters
lnt_buf_mux          Switch of the buffer halves between the covariance, combiner and correlator reads
lnt_apb_clk_req      Register bank and weight domain clock requests for APB transfers
==================== ====================================================================

A unit of more than about 600 lines of logic is split along its stages into
blocks named after it. ``lnt_regs`` contains the APB decode, the global
page, the staging sample, the root writes and the read multiplexer. Its block
``lnt_regs_page`` holds the registers of one context page and is placed once
per context. Each page contains ``lnt_regs_cmd``, with the command pulses and
the push result, and ``lnt_regs_irq``, with the interrupt status.
``lnt_regs_weight`` holds the weight window requests, the WDATA read wait and
the lock lookup of the addressed context and set. ``lnt_seq``
contains the result FIFO, the abort decision and flags, the slot state of
each half and the half release. Its block ``lnt_seq_pair`` arms, starts and flushes the
unit pairs and builds their start contexts, ``lnt_seq_job`` issues the
detector jobs in processing order together with the detector flushes by
entry, and
``lnt_seq_xf_pad`` completes a transform that a correlator flush cut short.

``lnt_prach_top`` contains the unit instances, the port qualifiers, the domain
requests and the handshake links between gated domains. The buffer switch and
the register bank clock request are placed in modules of their own.
``lnt_buf_mux`` connects each half to the unit that the sequencer selects for
it, and its selects are sequencer flops. ``lnt_apb_clk_req`` requests the bank
clock from the setup phase of a write until PREADY. A write to ``WADDR`` or
``WCMD`` and every ``WDATA`` transfer request the weight domain instead and
leave the bank and the report writer gated, because no bank flop changes and
the request and response flops of the transfer run on the ungated clock.
``lnt_apb_clk_req`` repeats the decode condition of ``lnt_regs`` outside that
unit, so ``lnt_regs`` has no path from an input port to an output port.

The common wrappers are ``lnt_ram_sp``, ``lnt_ram_1r1w``, ``lnt_clk_gate``,
``lnt_rst_sync`` and ``lnt_fifo``, with the assertion macros in
``lnt_assert.svh``. Under ``LNT_ASAP7`` the RAM wrappers map arrays over
4,096 bits to the ASAP7 ``fakeram`` and ``fakeregfile`` macros and the clock
gate to ``ICGx1_ASAP7_75t_R``.

3 Dataflow
==========

3.1 Occasion Buffer
-------------------

A row is the samples of one stream in one symbol, 36 beats for LRA 139 and
216 beats for LRA 839. Row ``r = symbol x streams + stream`` is stored in bank
``r mod NUM_STREAMS`` at address ``(r div NUM_STREAMS) x row_beats + beat``.
All streams of one subcarrier in one symbol therefore lie in different banks,
and one read of every bank returns four subcarrier vectors. Each bank holds
432 words, so a half holds 12 symbols of LRA 139 or 2 symbols of LRA 839 at
the full stream count.

Each half has one owner record with the owner (free, ingress or processing)
and the queue entry of the occasion. A half is released only by its current owner for that
occasion. In processing, exactly one of the covariance reader, the combiner
with the whitener's write-back, or the correlator drives the half's bank ports
through ``lnt_buf_mux``. The processing owner gives the half back after the
correlator's last row-exponent read of the occasion, so the next packet can be
stored while the previous occasion is still in detection or waits for ring
room. An aborted occasion gives its half back through the owner record within
a few cycles, whatever state its detector job is in.

The ingress takes the covariance source from the matched descriptor together
with the other row parameters. In its first stage a lane mask selects the
parts that decide the one-bit storage shift of a word. With the sequence source
the mask holds the sequence lanes of the beat, and only words with a sequence
subcarrier raise the stream exponent. With the preamble-free source the mask
holds all four lanes and every word raises it. The mask comes from registers
and the beat index, so the source adds no stage and leaves the input register
and TREADY timing as they were.

3.2 Two Occasions in Flight
---------------------------

Every unit serves occasions in the processing order of section 3.7. Two
occasions can be in
processing at once, one per half, so the covariance and factorization of the
second occasion run while the first is whitened or correlated. The ingress
takes whichever half is free and holds TREADY low while neither is.

Every stream beat enters a two-entry input register (a beat register and a
skid register) before the tag is decided, so TREADY comes from a flop (ANDed
with ``rst_ni`` at the port) and never follows TUSER or TVALID of the same
cycle, and a matched packet still streams at one beat per cycle. The beat
after TLAST is refused until the beat with TLAST has left the input register.
This only costs cycles behind a packet of one beat, whose beat is judged while
the packet control is still idle, and it keeps a first beat after TLAST from
waiting behind an earlier beat to be judged.

The configuration of an occasion is sampled when its descriptor is pushed and
travels with it through every unit. A unit takes its copy at its start, so the
start of a second occasion never changes the work of the first.

3.3 Covariance Reader
---------------------

The covariance unit reads the rows of an occasion symbol by symbol, one word
of every stream per read, and passes one aligned subcarrier vector per cycle
to the pair registers in front of the MAC lanes. Every row is read as one or
two spans of beats, each with its first and last subcarrier. With the sequence
source the one span holds subcarriers ``kbar`` to ``kbar + LRA - 1``. With the
preamble-free source the spans hold the guard subcarriers below ``kbar`` and
above the sequence, which are 2 beats of an LRA 139 row and 7 beats of an LRA
839 row at every ``kbar``. The sequence subcarriers of a beat that also holds
guard subcarriers are skipped, so the lanes see exactly the ``F x SYMBOLS``
free vectors of the occasion. The spans are computed from the descriptor when
the unit starts and kept in registers, so the selection per beat is a compare
of the beat index against them.

The covariance phase of the budget case is given in the following table for
both sources, counted from the start of the unit to its done pulse. Each
test prints the figure in ``make test``.

========================== ====== =================
Source                     Cycles Measured by
========================== ====== =================
Sequence                   14,351 cov_large
Preamble-free              683    cov_free_large
========================== ====== =================

3.4 Detection Path
------------------

The correlator reads one whitened row per lane at four samples per cycle,
multiplies it by the conjugate root sequence and pads it to the transform size.
In the large build two lock-stepped lanes take streams ``s`` and ``s + 1`` of
the same group and root and share the Zadoff-Chu generator. The inverse FFT
emits each transform as words of four bins in an order of its own, and the
detector accumulates each word at its address in the power delay profile, so
no reorder buffer is needed after the transform. The profile is double
buffered, so the scan of one root overlaps the accumulation of the next.

The occasion noise figure of the header is accumulated root by root. The scan
hands over the noise sum and bin count of a root when its noise pass ends,
before the threshold tests of that root. The detector adds the sum into a
59-bit register split at bit 30, with the carry of the lower half folded into
the upper half in the next cycle, and the count into a 16-bit register. The
sum is normalized in two further cycles by the same circuit as the record
powers. Both registers are cleared when the last record of the report is
accepted or the job is aborted. The header waits until the normalization is
done. The threshold tests of the last root take longer than these four cycles,
so the wait does not delay a report.

An abort flushes the correlator, but the transforms already in the inverse
FFT still reach the detector, and the queue entry of the aborted occasion can
be pushed again once its report is committed. Every transform therefore
carries the entry and the processing order number of its occasion, taken by
the correlator from the configuration at its start. A beat is taken only
when its entry and order number both match the accumulating job, and any
other beat is dropped while a job accumulates. While no job accumulates,
every job in the detector queue has passed accumulation, so a beat whose
order number is not after that of the newest job to enter is dropped as a
leftover, and a beat of a later occasion waits until its job enters. The
comparison is taken modulo 2^16. It is exact because a leftover is dropped
within the latency of the transform path after its abort, long before half
of the order numbers have been used. Plan items are matched on the entry in
the same way. The plan store keeps two killed entries, that of the last abort
target and that of the last accumulating job that a kill hit, because a
context reset can kill the accumulating job in the cycle in which an abort
hits another job. The rest of either plan that is still on the channel is
dropped, whatever job accumulates next.

The detector names every job by its queue entry. A flush carries the entry,
and at most one queued job holds it. The flush and its entry are registered
at the detector input and act in the following cycle, because the sequencer
decides an abort late in the cycle. The detector also registers whether a
header was accepted and for which entry. A flush whose target accepted its
header in the flush cycle misses, and so does one whose target accepts its
header in the cycle in which the flush acts. In that cycle a head that the
flush hits already shows status ABORTED, so its header is the same as if the
flush had acted at once. Beats, plan items and scan starts stall in the
cycle in which the flush acts. A flush whose entry no queued job holds sets
a pending bit of that entry, one bit per queue entry, and the bit aborts the
job of the entry when it enters and is then cleared. A context reset can
leave several pending flushes at once. A flush of an entry whose queued job
is already silent sets no bit, because the entry may later carry a new
occasion. The sequencer must therefore flush only an entry whose job has
been issued and has not left the detector, apart from a report start in the
flush cycle.

A report leaves the detector as store records. The detection records go
first, at record index 1 to D in increasing preamble order, and the header
goes last, at index 0 with ``last`` set. The report has started when the
header is accepted, and ``report_start_o`` with ``report_start_entry_o``
marks that cycle. An abort that arrives while the detection records are
being sent still succeeds. The records already sent stay in the store slot,
but the header then carries status ABORTED and a count of zero, so the
writer reads only the header. The record handshake waits only for the write
port of the store, which is always free after reset.

While ``ctx_resetting_i[c]`` is high, every queued job of context ``c`` that
has not started its report is killed as by a flush and marked silent, and so
is a job of ``c`` that enters in that time. A silent job leaves the queue
without records and without a report start, because by the time it reaches
the head its entry may belong to a new occasion of the context. The context
reset therefore never waits for the detector. A record of the head that is
offered and not yet taken when the kill comes is taken back in the next
cycle. The writer never sees the difference, because the store drops every
record of a context while that context resets. Unlike a flush, a reset kill
does not stall beats or plan items, which keeps it off ``in_ready_o`` and
``plan_ready_o``. A beat or root item of a job taken in the cycle of its kill
opens no profile bank or plan bank. A scan does not start for a head that is
killed in that cycle.

The entry of a silent job is freed when the reset of its context ends, which
can be before the job has left the queue. The job of the next occasion of the
entry then waits outside the detector until the silent job has left, while
the plan items of that occasion can already arrive. Once its context no longer
resets, the slot of a silent job is therefore stale until the next job enters
it, and a kept entry whose slot is stale drops no plan item. The reset stops
the correlator, so what is left of the plan of a job that it silences is on
the channel in the cycle of the kill, or in the cycle in which the job enters
if it enters silent. That rest is dropped as a leftover from that cycle on,
before the entry can be reused. A job that enters silent with a pending flush
lost its rest to that flush, so no leftover starts for it.

3.5 Restricted Sets
-------------------

The generator already searches the inverse ``q`` of every root, so it hands
the shift distance and its sign to ``lnt_shift_plan`` as soon as the search
ends. The planner computes the variables of the standard's case tables with
one restoring divider that produces one quotient bit per cycle. The products
it needs are taken from the remainders of the same divisions, and the case
conditions are multiples by small constants, formed with shifts and adds. A
root is planned in 11 cycles on average and 38 at most (case B3), well inside
the inverse search of the next root. The zone count goes to the correlator
first, which then either correlates the root or skips it without a buffer
read. The zone starts follow to the detector as plan items, one per cycle, as
soon as the detector has a free plan bank. The items of the next root can wait
while the detector scans, without holding up the correlation of that root.

The detector keeps the plan of a root beside its profile bank. The restricted
scan derives the ghost offsets and the first bin of each zone with a
multiplication by 1250/2^20 and one correction step, which is exact for every
shift distance and zone start. The combined metric is built per zone: every
term reads one word of four bins to fill its previous-word register and then
one word per group of four zone bins, so a zone costs ``T x (groups + 1)``
reads plus ``T`` reads at the ghost bins of its peak. The ghost bins of every
peak are marked in the same 1,024-bit peak map as the peaks, so the noise pass
covers their windows without a pass of its own. The threshold block takes a
46-bit metric and forms ``THRESHOLD x T x S`` in a stage of its own. An
occasion ends on the PLAN_END item, because only the planner knows when the
walk ends, and an occasion without a correlated root is reported from its job
and that item alone.

3.6 Beam-Domain Front End
-------------------------

In beam mode every port beat updates the same word of every beam row of its
symbol, and those rows lie in distinct banks, so ``lnt_beam`` reads every bank
of the ingress half at one address, adds the products of the beat and writes
every bank back. The banks are single-port, so the read and the write of a
beat take two cycles and the ingress accepts one beat every two cycles. The
ingress side of ``lnt_occ_buf`` is therefore as wide as the processing side,
with one request per bank, and the ingress forwards either its own direct-mode
write or the requests of ``lnt_beam``.

``lnt_beam`` holds ``NUM_STREAMS / 2`` lanes, each forming two beams of the
four samples of a beat, so half of the beams are formed in each cycle. A
complex product takes three real multiplications
(``x_r (w_r + w_i) - w_i (x_r + x_i)`` and ``x_r (w_r + w_i) + w_r (x_i - x_r)``),
which is exact and saves a quarter of the multipliers. The pipeline runs from
the accepted beat through the multiply, the product rounding, the alignment
to the larger exponent, the add with the fit decision, and the rounding with
saturation, to the write request. A word is read in the multiply cycle and
written five cycles later, far inside the row distance of 72 cycles, and an
assertion checks the distance. A beat is never taken five cycles after
another, because its read would then meet a write in the same bank.

The weights of a row's port are read from the weight RAM at the row's first
beat into registers. The ingress registers the beat towards ``lnt_beam``, and
the weight read goes out in the same cycle, so a row costs about two cycles of
bubble. The weight domain is clocked for a few cycles after each row end for
that read, and otherwise only for register accesses. APB reads of the weight
RAM have priority over a row load, which then waits a cycle.

The weight RAM holds ``NUM_CONTEXTS x 2 x 64`` ports of ``NUM_STREAMS``
words, and port ``p`` of set ``s`` of context ``c`` is entry
``128 c + 64 s + p``. Every context has its own ``WADDR``, staging register,
written flags and ready bits in the weight domain, and a register access
reaches only those of the context named in its request. ``lnt_beam`` takes
the context of the occasion from ``beam_occ_t.ctx`` at the occasion start and
names it in every row load.

The ingress keeps one received flag per symbol and port (768 flags) for the
ROW_DUP check, one first-row flag per symbol and a row count. On TLAST, a drop
or an abort it stops sending beats and waits until ``lnt_beam`` reports no
beat in flight before it hands the half over or releases it, and it keeps its
own domain and the beam domain requested until then. The occasion stays open
for its context (``ctx_open``) through that drain, so a context reset ends
only after the last beam write has landed. The context is taken from a
register loaded at the packet start, because the context register of the
matching is loaded again by a first beat of another context that is
discarded during the drain. The descriptor pool
holds one lock bit per entry for the weight set it names and releases it at
the report commit, at the ingress error result, at an abort or at the end of
a context reset. The lock of a set is the OR over the entries of its context.

3.7 Contexts
------------

Inside the block an occasion is named by its queue entry. ``lnt_desc_q``
holds the 16 entries as a pool and allocates the lowest free entry at an
accepted push, passing over entries that still have a result in the ingress
(see below). Each entry carries its context, and a 16 x 16 age matrix,
written at the push, orders the entries. The oldest entry of any subset
(the oldest waiting entry of a context, or the oldest entry of a context
whose report has not started) is therefore found by parallel compares over
the 16 entries, without a search over a RAM. Each context has its own count
against its quota, sequence number, staging root slot and copy of its
staging list. The copy is needed because the RAM read port belongs to the
correlator and the contexts stage their lists at the same time.

An occasion enters the processing order when the ingress decides its
outcome. The ingress results therefore leave in that order, and ``lnt_seq``
writes ``cfg.order`` from a running 16-bit count as each result leaves its
result FIFO, into the configuration that it hands to the units and the
detector. The entry in ``lnt_desc_q`` holds no order. Jobs leave in the
order of the slots and the FIFO, so no order counter is compared.

The abort of a context takes the oldest entry of that context whose report
has not started, with a report start in the same cycle counted first, and
hits only if its tag is ``ABORT_TAG``. The report start comes late in the
cycle from the detector, so ``lnt_seq`` finds the oldest and the second
oldest candidates of the context from registered state alone, with their tag
compares and issued flags. The report start then only chooses between them,
and a start of the oldest candidate moves the target to the second. The
flush of a hit whose job has been issued leaves in the same cycle. Every
other detector flush waits in a mask of entries and leaves one per cycle. A
flush of an abort seen while the detector is gated enters the mask in the
next cycle and does not count as pending for the reset of its context in the
cycle of the decision, which is safe because a resetting context takes no
abort. A flush leaves the mask only once the job of its entry has been taken.
The flush of an occasion killed after its correlator start while its job
still waits for the job register therefore waits as well, and it is dropped
if a context reset empties the slot first, because a flush that found no job
would leave a pending bit in the detector that no job of the occasion clears.

The ingress takes the context from TUSER[23:22] and looks only at the
waiting entries of that context. The mode of the beat at the port is taken
from the oldest waiting entry of the context that the beat names, so the
beam-mode pacing of a first beat does not depend on other contexts.

A first beat that matches a later waiting entry of its context starts the
packet at once. The older waiting entries of the context are decided as
MISSING_DATA in that cycle, and an aborted waiting entry is decided as
ABORTED in the cycle the abort is seen, whatever the state of the stream,
unless its entry was reused as described below.
``lnt_ingress_result`` holds these results, one bit per entry, with a
16 x 16 matrix that marks for each owed entry the owed entries decided before
it. Entries decided together are ordered by the age matrix. The result
register takes the owed entry that has no earlier owed entry, one per cycle,
and the result of a packet waits only for the owed entries decided before
the packet's outcome. Because ``data_adv`` names one entry per cycle, the
owed entries are advanced in the background in the cycles that no packet
start uses, and each result leaves only after its advance. The ingress
hides entries not yet advanced from its view of the waiting list, and
``ctx_open`` stays high for their context, so a context reset ends only
after the pool has seen every advance.

A context reset takes the following steps:

* In the cycle after the command its waiting entries are removed and marked
  as started, its root list reads as not written and its sequence number
  restarts. From then on every entry of the context counts as aborted in
  ``lnt_seq``, so the abort machinery kills its slots, releases its halves
  and ends its open packet. Results of the context leave the result FIFO
  without a job and without an order number, and a slot of the context is
  emptied without a job. A job of the context still in the job register of
  ``lnt_seq_job`` gets a detector flush. A job that has entered the detector
  is killed there and leaves silently, so it gets no flush, and a flush of
  it still waiting in the mask is dropped. Such a flush could reach the
  detector after the job has left, and its pending bit would then abort the
  next occasion of the entry.
* The reset ends, and RESETTING falls, once the context has no open occasion
  at the ingress, no slot, owned half or pending flush in ``lnt_seq``, no
  job that leaves the detector next (``det_next``), the writer shows
  ``ctx_quiet``, and one settle cycle has passed. The entries of the
  context are then freed, its count becomes zero and its locks are
  released, so they count as free for QUEUE_FULL and the allocation from
  the first cycle after RESETTING falls.
* A killed job at the head of the detector queue is drained without
  records and leaves with ``report_drop`` instead of a report start.
  ``lnt_seq`` settles its entry in the same cycle, which marks it as
  started. Every job of the context that is not queued behind a job of
  another context is therefore gone when the reset ends.
* A result or job of the context can still be queued behind another
  context when the reset ends: a result on its way from the ingress or in
  the result FIFO, a job in the job register, or a job held in the detector
  behind another context's job. Its entry is freed all the same, and
  ``lnt_desc_q`` names it in ``reset_stale`` in the cycle of the end. The
  item is then stale and ``lnt_seq`` keeps it away from a new occasion of
  the entry, as described below.

The queue entry is the identity of an occasion in the detector (its job,
flush and pending bit), in ``lnt_seq`` (its result, job register, flush mask
and stamp) and in the report path. A freed entry can be pushed again while
a stale item of its old occasion is still queued, so each stale item is
marked and kept from acting on the new occasion. The per-entry state that
follows an entry's occasion (the live, waiting and started bits in
``lnt_desc_q``, the aborted and jobbed bits in ``lnt_seq`` and the flush
mask in ``lnt_seq_job``) is cleared through the live bit, which is low for
at least one cycle between two occasions of an entry. The stale marks are
given in the following table.

================= ================================= ====================================================
Stale item        Mark                              Rule
================= ================================= ====================================================
Result in ingress Entry of an owed or held result   Allocated last, and a new occasion in it is not decided until the result has left
Result            Count per entry in ``lnt_seq``    Dropped at the FIFO head with no job, order or settle
Job in register   One bit in ``lnt_seq_job``        Holds ``ctx_drop`` of its context until it fires, so it enters killed
Job in detector   Bit per entry in ``lnt_seq_job``  Its drop settles nothing, a new job of the entry waits for it to leave
================= ================================= ====================================================

The results of an entry leave the ingress and the result FIFO in decision
order, so the stale results of an entry reach the FIFO head before a result
of its new occasion. The count is two bits wide, because a new occasion can
be decided and reset again before the old result has left. A job is fired
only while the detector holds no job of its entry, which can only be a
stale one, so the stamps of two occasions of an entry never meet. A flush
of an entry whose stale job is still held waits in the flush mask until
that job has left, because the detector skips a flush that finds a killed
job of its entry. It then reaches the new job. Such a flush is not counted
as pending for a reset, because its job is still in ``lnt_seq``, and the end
of that reset clears it with the entry.

A stale result can still be inside the ingress, as an owed bit, in the
result register or as the packet result, when its entry is freed. The
ingress names these entries in ``ingress_held``, and ``lnt_desc_q``
registers the vector to keep it off the allocation path. A push takes the
lowest free entry that is not held, and a held entry only when no other entry
is free, so while clear entries remain a reset holds back no occasion of
another context. QUEUE_FULL still counts every free entry. The registered
copy is one cycle late, which is safe because an entry becomes held only
while it is live.

A new occasion in a held entry, of any context, is not decided until the old
result has left, because the owed bit, the result order and the lock release
of ``lnt_desc_q`` all name the entry. Its abort is decided after that. A first
beat waits in the input register, so TREADY falls behind it, only when its
decision touches a held entry, that is when it matches that entry or would
skip it as an older waiting entry of its context. A beat that matches an
entry older than every held entry of its context starts at once, and a beat
with no match is discarded at once. For each entry the ingress forms, without
the beat, whether it or an older waiting entry of its context is held, so the
tag compare of the beat meets that flag only in the last AND-OR, as it meets
the match. A result that leaves the ingress while its entry waits is
therefore stale, and ``lnt_desc_q`` releases no weight lock for it. The wait
ends when the result FIFO takes the result, which behind a blocked FIFO head
can be as late as the report start of the occasion that holds the detector.

``lnt_seq`` stamps every job that enters the detector with a 5-bit count of
the jobs issued. The detector leaves jobs in issue order, each with a report
start or a drop, so ``lnt_seq`` counts the stamp of the next job to leave.
The held entry with that stamp is ``det_next``, and while the detector holds
no job, the job in the job register is. A report start or a drop shows that
every job stamped earlier has left, and a detector that is not busy holds no
job. The jobs held at once cover at most 16 consecutive stamps, which the
fifth bit orders.

The wait for ``det_next`` is bounded. A killed head drains the records that
it has buffered at one per cycle (at most 64), and each further killed job
leaves within a few cycles. At most five jobs of the context can be next in
turn (four in the detector and one in the job register). ``lnt_seq``
registers ``det_next`` and ``lnt_desc_q`` registers the wait per context,
so a job that becomes next in the last two cycles of a reset is left stale.
Leaving a job stale keeps the end of a reset within the bound of the
interface specification when the detector is busy with another context. The bound holds if the writer's part ends within it, which is the
writer's own rule. The rules that the interface specification leaves open
and that the queue side decides are listed in the following table.

=============================================== ====================================================
Case                                            Rule
=============================================== ====================================================
Push of a resetting context, queue full         Refused with DISABLED, ahead of QUEUE_FULL
Push around the end of a context reset          A push whose setup phase is in the last cycle in which a read shows RESETTING at 1, or in a later cycle, is decided normally, and an earlier one is refused with DISABLED
Root write while the context is resetting       Counts for the next push
Job of the context next to leave the detector   Reset ends after the detector drops it, entry freed
Result or job queued behind another context     Entry freed at the end of the reset, item left stale
Push of an entry with a stale job in detector   Accepted, the new job waits until the stale job has left
Push while a free entry has a result in ingress Given the lowest free entry without one, a held entry only when no other is free
First beat of a context with a held entry       Waits only when the held entry is its match or older than its match
Two aborted waiting entries of two contexts     The older entry enters the processing order first
First beat of a context before a beam packet    Paced by the oldest waiting entry of its own context
Weight lock in the push and entry-write cycles  Given by ``lnt_desc_q`` as before the contexts
=============================================== ====================================================

The signals between the queue side and its neighbours are given in the
following table.

====================== ======================== ===================================================
Signal                 From, to                 Meaning
====================== ======================== ===================================================
entry_live             lnt_desc_q, seq          Entry owned by a context
entry_waiting          lnt_desc_q, ingress      Entry waits for its packet
entry_started          lnt_desc_q, seq          Report started, or removed by a reset
entry_older            lnt_desc_q, seq, ingress Age matrix, [i][j] set when entry i is older
data_adv, entry        ingress, lnt_desc_q      The outcome of the entry is decided
settle                 lnt_seq, lnt_desc_q      Entries that leave without a report
reset_stale            lnt_desc_q, lnt_seq      Entries freed by a reset end with a result or job still queued
ctx_stale              lnt_seq, lnt_desc_q      The job register holds a stale job of the context
det_next               lnt_seq, lnt_desc_q      Entry whose job leaves the detector next
report_drop            lnt_det, lnt_seq         The head job left without a report start
det_busy               lnt_det, lnt_seq         The detector holds a job or data
proc_busy              lnt_seq, lnt_desc_q      The context holds a slot, half or pending flush
ctx_open               ingress, lnt_desc_q      The context has an occasion that still holds its half (its beam drain included), or an entry decided at the ingress and not yet advanced
ingress_held           ingress, lnt_desc_q      Entries with a result still inside the ingress (owed, result register, packet result)
ctx_resetting          lnt_desc_q, seq, ingress Context reset in progress (RESETTING)
ctx_drop               lnt_desc_q, lnt_rpt      Drop records of the context (RESETTING or ctx_stale)
ctx_reset              lnt_regs, lnt_rpt        Reset pulse of the context, one cycle ahead of ctx_drop
waiting_aborted        lnt_desc_q, top          Wakes the ingress for an aborted waiting entry
====================== ======================== ===================================================

3.8 Report Store and Writer
---------------------------

The report store holds one slot of 65 records of 128 bits for each of the
16 queue entries, 133,120 bits in one ``lnt_ram_1r1w`` of 1,040 words, which
maps to 18 ``fakeregfile_128x64`` macros under ``LNT_ASAP7``. Record ``k``
of entry ``e`` is stored at word ``65 e + k``. A record passes one register
stage before the write, and the store never holds a record back. Each slot
has a state, a context, a length, a status and a completion stamp in flops.
The slot states are given in the following table.

============ ==================================================================
State        Meaning
============ ==================================================================
Empty        No record of a report is held
Filling      Detection records arrived, the header has not
Complete     The header arrived, the report waits for the writer
Writing      The writer holds the report and may have bursts of it on the bus
============ ==================================================================

The header completes a report. Its length is the detection count of the
header plus one, and it takes the next value of a 5-bit stamp. At most 16
reports are held, so two stamps compared modulo 32 give their completion
order, which is the processing order. The entry is also appended to the
order list of its context, a FIFO of 16 entries. Reports of one context
complete in push order, so the head of that list is the oldest uncommitted
report of the context. The head entry, length, stamp and status of every
context are registered towards the writer.

A context is eligible when its head is complete, its ring is enabled, not
halted and not reloading, the context is not resetting, and the room of the
ring is at least the head length. Whenever the writer holds no report it
takes, among the eligible heads, the one with the oldest stamp. The pick
waits one cycle after a producer update of any ring, because the next head
of that ring becomes visible only then and may be older than every other
head. A report therefore never passes an older report of its own context,
and a report of another context passes it only while its ring is full,
halted or disabled.

Every ring has its own copies of base, size and consumer index, its
producer index, room, halt and pending reload. The writer works on one report
at a time, with the bursts, the four outstanding addresses and the producer
update of the single ring before contexts. Each burst is queued for the
data channel in the cycle its address is presented, and the data channel
reads its records from the store slot of the report and offers them without
waiting for AWREADY. At the commit the producer index
of the ring advances, the slot empties and ``commit_o`` with
``commit_entry_o`` frees the queue entry. On a SLVERR or DECERR the writer
issues nothing more, collects the outstanding responses, halts only that
ring and returns the report to its slot as complete, where the halt keeps it
from being taken. A resume clears the halt and the report is written again
from its first record.

A context reset reaches the writer as the register file pulse
``ctx_reset_i[c]`` in the cycle after the access phase, followed by the held
state ``ctx_resetting_i[c]``, so the writer counts the context as resetting
from the same cycle as ``STATUS.RESETTING``. The pick and the ``busy`` field
use the held state alone, because the ring enable falls with the pulse.
Assertions in ``lnt_regs`` (the ring enable is low from the pulse on) and in
``lnt_rpt`` (no pick and no burst of a context while either input is high)
check that rule.
While either is high the store drops every record of context ``c``, empties its slots that are not in writing and flushes its
order list, and the writer clears the producer index, the halt and the
pending reload of ring ``c``. If the writer holds a report of ``c``, it
issues no further burst, sends the data beats of the bursts already issued,
collects their responses without status, halt or producer move, and then
empties the slot. ``ctx_quiet_o[c]`` is registered high when no slot of
``c`` holds a record or a report. The writer clock must run while any
context resets, so that the producer index is cleared even when the writer
holds no report.

The per-context state of the writer, returned to the register file in
``ring_state_o``, is given in the following table.

============== ================================================================
Field          Meaning
============== ================================================================
prod           Producer index of the ring, with the new value already in the commit cycle
reload_clears  A reload in this cycle clears the producer index
resume_clears  A resume in this cycle clears the producer index
ring_full      The head of the context is complete and waits for room
halted         The ring is halted after a write error
busy           The writer holds a report of the context, the ring is halted, a complete report of the context waits for an enabled ring, or a report was committed in the cycle before
bus_error      One-cycle event at the first error response of a report
report_done    One-cycle event at the commit of a report of the context
report_status  Status of the committed report, valid with report_done
============== ================================================================

3.9 Register Pages
------------------

The APB address is split into a page (``paddr_i[14:12]``) and an offset. The
offset is decoded once in the setup phase into a one-hot select for the
global map and one for the context map, and the page chooses between the
global page, one of the ``lnt_regs_page`` instances and PSLVERR. Every
response still comes from flops, with no wait state except for a WDATA read
and a setup phase in reset. The bank registers of all pages, the quotas and
the staging sample run on the register bank clock, which is enabled only for
APB writes outside the weight registers. The interrupt status, push result,
command pulses, discard counter and ring check of every page run on the
ungated clock, about 60 flops per context.

The ``paddr_i`` input leaves 40% of the period to the read data flops, so the
read path has no encoded select and no multiplexer across the pages. Each
page receives the context select ANDed with its own page match, so a page
that is not read returns a zero word and the page words are ORed. The
read data is held in two registers on the ungated clock, and PRDATA is their
OR. At most one of them is non-zero in an access phase, and both are zero
outside it. Their contents are given in the following table.

================= ====================================================================
Register          Contents
================= ====================================================================
``prdata_q``      Words of the context pages, IRQ_SUMMARY and the data of a WDATA read
``global_data_q`` Other words of the global page, and ID and CAPS of every page
================= ====================================================================

IRQ_SUMMARY is kept with the page words because its pending terms include
the write of the same cycle and arrive late through the pages.
``global_data_q`` adds 32 flops on the ungated clock. PSLVERR is decided on
the one-hot selects of both maps side by side. A QUOTA write compares its new
value with the room that the other quotas leave, which is computed from the
bank alone, so no adder follows ``pwdata_i``.

The staging registers of the pushing page are sampled into ``stage_cfg_o`` in
the access phase of the push write, with ``ctx`` set and ``entry``, ``order``
and ``seq`` at zero. The sample holds until the next push of any context, so
it is stable in both cycles in which the queue reads it. Root writes leave
through one port with the context of their page, because one APB write is
decoded at a time. ``irq_o`` is a flop of the OR of the enabled status bits
of all pages, and ``IRQ_SUMMARY`` reads the same terms.

The specification leaves the rules of the following table to the design.
Each is the behaviour of ``lnt_regs`` and its blocks, and the unit testbench
checks each of them.

======================================== ==================================================================
Case                                     Rule
======================================== ==================================================================
Weight lock of a push                    The register file adds the lock in the cycle of the push pulse (the cycle after the access phase). The queue side holds it from its decision onwards.
CMD with RESET and PUSH                  Both pulses are sent in the same cycle, and the queue side refuses the push with DISABLED. ABORT and RESUME of that write are dropped by the register file.
Resetting view                           The context counts as resetting from its reset pulse until ``ctx_state.resetting`` falls, so ``STATUS.RESETTING`` reads 1 in the first cycle after the access phase.
RESET while resetting                    The write clears the registers again and sends another reset pulse, which the queue side may take as part of the running reset.
Ring at a context reset                  ``CTRL.RING_ENABLE`` and ``RING_CONS`` are cleared at the end of the access phase. A write that sets ``RING_ENABLE`` while resetting leaves it at 0 and sets no status, and a ``RING_CONS`` write is taken.
Clearing RING_ENABLE                     Honored while ``ring_state.busy`` of that context is 0, whatever the writer does for other contexts.
Event in the reset's access phase        Cleared with the rest of ``IRQ_STATUS``, ``PUSH_RESULT`` and ``DISCARDS``.
QUOTA write                              Only bits 4:0 count. PSLVERR when the five-bit quotas after the write add up to more than 16.
Global IRQ_ENABLE                        Bit 3 alone is stored. The other bits read as zero.
Global page offsets of a context page    PSLVERR, as for any offset that the global page does not map, and the same for the global offsets in a context page.
======================================== ==================================================================

4 Processing Budget
===================

The budget case is a pair of back-to-back B4 occasions (LRA 139, 12 symbols,
``NCOH`` = 1, 4 roots, 16 streams), repeated every 212,500 cycles. Each must
be reported within 106,000 cycles of its own last sample. The phase budgets of
one occasion in the large build are given in the following table.

============================================= ================================================ ======
Phase                                         Rate                                             Cycles
============================================= ================================================ ======
End of occasion checks                                                                         20
Covariance over 12 x 139 vectors              16 complex MACs per cycle, 136 products a vector 14,400
Normalization and loading of 136 entries                                                       200
Cholesky, one attempt                         one pipelined complex MAC                        1,500
Combining and whitening of 12 x 139 vectors   16 lanes, two vectors interleaved per lane       16,200
Correlation, 4 roots x 16 streams x 12 groups two lanes, one 256-point transform per 64 cycles 24,600
Last scan and report                                                                           600
============================================= ================================================ ======

By these budgets, the first occasion of a pair is reported about 57,500
cycles after its last sample. The second arrives about 6,700 cycles later,
runs its covariance once the first's covariance is done, is whitened after the
first's whitening and is correlated after the first's correlation. It is
reported about 75,400 cycles after its own last sample. A Cholesky retry adds 1,500 cycles. The measured
figures are given in ``doc/results.rst`` section 3 with the make target that
produced them.

5 Departures from the Thesis
============================

The covariance is taken over every sequence subcarrier rather than the even
ones only. A comb-2 interferer on the odd subcarriers is otherwise absent from
the estimate and passes the whitening at full strength. The cost is about
7,200 cycles per occasion, which the budget holds.

The whitened values are scaled by the largest reciprocal diagonal exponent
seen so far along the vector, and the working Cholesky factor keeps 24
fractional bits, with Q1.15 only in the copy handed to the whitener. Both are
needed to stay below -45 dB error vector magnitude at loaded condition
numbers of 10^4.

6 Operand Isolation
===================

Every multiplier array of the covariance, Cholesky, combining, whitening,
correlator, transform and detector units takes its operands from registers that load only in a cycle
that issues an operation to that array and keep their value in every other
cycle. An idle array therefore sees no input transition while its unit is
clocked, and the product registers behind it keep their last value. Holding is
used rather than forcing the operands to zero, which costs a transition into
zero and another out of it around every idle stretch. Beside each of these
arrays a concurrent assertion checks that its operand registers are stable
after every clock edge without an issued operation. The beam lanes are the
exception: their weight and sample operands change with every beat anyway,
and they are forced to zero between beats, as the interface specification
states for the beam datapath.

The multiplier arrays of the design are listed in the following table. Width
is the operand width of one real product and count is the number of such
products in the large build.

=============== ===================================== ===== ========== ======================================================= ======================
Unit            Array                                 Count Width      Operands held still by                                  Assertion
=============== ===================================== ===== ========== ======================================================= ======================
lnt_cov_lane    Covariance products of two vectors    64    15 x 15    Row and column registers, loaded with a lane operation  OperandsHeld_A
lnt_chol_mac    Complex MAC, each product in halves   8     28 x 14    A and B registers, loaded with an issued operation      OperandsHeld_A
lnt_chol_rsqrt  Seed slope, Newton step and diagonal  2     25 x 13    Operand registers, loaded in the five multiply steps    OperandsHeld_A
                                                                       of a pivot above the limit
lnt_white_lane  L x X products                        64    16 x 30    L and X registers, loaded with a product of the lane    ProductOperandsHeld_A
lnt_white_lane  Accumulator x reciprocal, in halves   64    26 x 17    Accumulator and reciprocal registers, loaded on the     RecipOperandsHeld_A
                                                                       diagonal step of the lane
lnt_det_acc     Transform squares in 9-bit pieces     48    9 x 9      Magnitude registers, loaded with a taken beat, lane 1   SquareOperandsHeld_A
                                                                       only when it carries a transform
lnt_det_mult    Threshold side, noise sum x THRESHOLD 4     16 x 16    A and B registers, loaded with a zone or root test      OperandsHeld_A
lnt_det_mult    Peak power x noise bin count          3     16 x 11    A and B registers, loaded with a zone or root test      OperandsHeld_A
lnt_corr        Whitened sample x conjugate reference 32    15 x 16    Sample and reference registers, and the product         OperandsHeld_A
                                                                       register behind them, loaded with an issued beat
lnt_ifft_sdf    Twiddle products, odd stages 1 to 7   128   18 x 18    Data and twiddle registers, loaded with a valid beat    OperandsHeld_A
                                                                       on a step, stage 1 never loaded for N = 256
lnt_beam_lane   Weight x sample, three per complex    96    16 x 17    Forced to zero while no multiply is issued, because     OperandZeroWhenIdle_A
                product                                                the operands change with every beat of a row
lnt_zc          none                                  0                Sequence built by modular additions                     none
lnt_comb        Occasion beat count, groups x beats   1     4 x 8      Occasion registers, loaded at the start                 CountOperandsHeld_A
lnt_comb        Row address, row x 36 or 216          1     8 x 8      Symbol counter and occasion registers, changed only     RowOperandsHeld_A
                                                                       when a read is queued or an occasion starts
lnt_white_out   Write-back row and address            2     4 x 4      Beat metadata register, loaded with each store read,    AddressOperandsHeld_A
                                                            8 x 8      NCOH and LRA loaded at the start
lnt_white       Factor store address                  1     4 x 4      Factor entry register, loaded with an accepted entry    AddressOperandsHeld_A
lnt_chol        Working factor address                2     5 x 5      Result tag register and output row counter              none
lnt_det_scan    Preamble base, root x SHIFTS          1     7 x 7      Root settings, loaded at the scan start                 BaseOperandsHeld_A
lnt_ingress     Bank address, row x 36 or 216         1     4 x 8      Stage 1 stream and symbol registers, loaded with an     none
                                                                       accepted beat
lnt_desc_q      Push checks and root list address     5     7 x 10     Staging registers, changed only by a register write     none
                                                            or less
=============== ===================================== ===== ========== ======================================================= ======================

The address and count products in the lower rows are a few gates each. Where
no assertion is listed, their operands are registers that change only with the
event given in the table. The free vector count of the FREE_COUNT push check
multiplies SYMBOLS by the constant 5 or 25. It is built from adders rather than
a multiplier array and is registered with the other push checks, so only its
flag reaches the push decision.

7 Unit-to-Unit Timing
=====================

Each unit is synthesized with a budget of 941 ps (40% of the 2,353 ps
period) from an input to its first flop and from its last flop to an output.
Inside ``lnt_prach_top`` a path may still pass through logic of two or more
units before it reaches a flop. Such a path is timed whole, from flop to flop,
by ``make synth`` at the WC corner. The figures of this section come from
``make synth-small`` on ``rtl/`` as of commit 75707cf. The later changes to
``lnt_rpt`` and ``lnt_regs`` (no write address in the cycle of an error
response, and the two flags that let the register bank read a clearing
producer index as zero) were not synthesized. The paths with logic in more
than one unit and less than half a period of slack in the small build are
listed in the following table, one row for each pair of units with its
slowest path. In the third column, top is the glue logic between the units
(domain requests, buffer switch and port qualifiers), which is placed in
``lnt_prach_top``, ``lnt_buf_mux`` and ``lnt_apb_clk_req``. Paths that start
or end at a port of ``lnt_prach_top`` are not listed.

=========== =============== ============================== ========== ====================================
From        To              Logic in                       Slack (ps) Slowest path
=========== =============== ============================== ========== ====================================
lnt_seq     lnt_ifft        seq, ifft                             418 slot_idx_q to mul_data_q
lnt_rpt     lnt_det         rpt, top, det, seq                    695 used_q to bank_state_q
lnt_rpt     lnt_ifft        rpt, top, det, seq, ifft             1001 used_q to u_meta_fifo count
lnt_rpt     lnt_seq         rpt, top, det, seq                   1070 used_q to u_long_fifo count
lnt_seq     lnt_comb        seq, comb                            1154 slot_idx_q to req_row_addr_q
=========== =============== ============================== ========== ====================================

Every path between units met 425 MHz in that run, and so did every port
path, with at least +379.8 ps (``paddr_i`` to the read data register of
``lnt_regs``). Hold before placement was -2.3 ps at the BC corner on 183 data
pins of macros, which is left to the hold repair of the layout.

The large build is synthesized unit by unit and timed as the linked netlists
of its units by ``make synth-large``. On the RTL of commit 39c59de every
setup path below zero at WC ran between two units, from ``slot_idx_q`` of
``lnt_seq`` through the transform handshake into the stage step of
``lnt_ifft``, which enabled every stage register. The slowest of its 869
endpoints had -557.2 ps, at the stage 1 twiddle registers. Every other setup
path met 425 MHz at WC. At BC the worst setup slack was +682.8 ps
(``paddr_i`` to the read data register of ``lnt_regs``), and hold before
placement was -2.3 ps at BC on 399 data pins of macros.

The transform stages therefore step one cycle after the input register of
``lnt_ifft``, from a flop, so the handshake from ``lnt_seq`` ends at that
register and at the step flops. Each butterfly stage keeps its own step
flop, and the tail and the output swaps share one in ``lnt_ifft``. A stage
takes the beat that the input register loaded in the cycle before, which
keeps the latency at 129 and 469 cycles, and the output buffer holds three
beats because its room counts the push already in flight. The step flops
reset to one, so that the stages first take the empty input register and the
age count of the transform stays equal to their own step count.
``lnt_ifft`` linked with its stages then has +509.7 ps at WC inside
(``make synth-unit-large-lnt_ifft``). With one step flop in ``lnt_ifft``
for all stages it had -16.4 ps, because that flop drove the step fanout of
every stage netlist. The linked large build was not timed again after this
change.

7.1 Port Budgets of a Unit Layout
---------------------------------

``make pnr`` lays out each unit of the small build alone, so every port of a
unit needs an input or output delay. Most units take the flat budget of
``syn/constraint.sdc``, which gives the unit 40% of the period between a port
and its nearest flop. The units and blocks in the following table have port
paths that do not fit that budget, either from an input straight to an output
or through long logic next to a port. They take one budget per port from the
full-design timing of ``make synth-small`` instead. The third column gives
the path that failed first under the flat budget.

================= ============================== =================================================
Unit or block     Instance in ``lnt_prach_top``  Port paths past 40% of the period
================= ============================== =================================================
lnt_occ_buf       ``u_occ_buf``                  ``in_bank_i`` through the bank decode to the macro write data
lnt_seq           ``u_seq``                      inputs to outputs (``report_start_i`` to ``det_flush_entry_o``)
lnt_white_out     ``u_white/u_out``              ``streams_log2_i`` to ``rexp_wr_o``
lnt_ifft_sdf      ``u_ifft/gen_sdf[7]``          after ``in_data_i``, stage with twiddle multiplier
lnt_ifft_sdf_even ``u_ifft/gen_sdf[6]``          not tried with the flat budget, stage without multiplier
lnt_det_scan      ``u_det/u_scan``               ``kill_i`` to ``done_o``
lnt_det_rscan     ``u_det/u_rscan``              not tried with the flat budget, budgeted as ``lnt_det_scan``
lnt_beam_weights  ``u_beam/u_weights``           ``req_i`` to ``load_grant_o``
================= ============================== =================================================

The whitening lane (``lnt_white_lane``) meets the flat budget alone. It
registers the shift of each term at its input two stages ahead of the
accumulator and aligns the term in the stage before the accumulator, takes
the start and the vector of the accumulator from the input read of the stage
before, and registers its saturation flag. Synthesized alone it has +546.3 ps
of setup slack at WC (``make pnr-synth-lnt_white_lane``).

The beam lane (``lnt_beam_lane``) meets the flat budget alone as well. It
registers the sample operands of its multipliers at its inputs, rather than
taking them from a register in ``lnt_beam`` that all lanes share, and takes
the first flag and exponent of the beat in the sum stage and registers them
for the align stage. The upper beams of a beat keep the samples that the lane
took for the lower beams. Each lane thus holds its own 200 sample operand
flip-flops. Synthesized alone it has +661.8 ps of setup slack at WC
(``make pnr-synth-lnt_beam_lane``).

``make budget`` reads the netlist of ``make synth-small`` with its hierarchy
and the constraints of the synthesis, and times it at the WC and BC corners
with recovery and removal checks off, as the synthesis query does. The delays
of each port are then derived as follows:

- The maximum input delay is the latest arrival at a cell behind the input
  pin of the instance, and the minimum input delay the earliest arrival.
- The maximum output delay is the period less the earliest required time at
  a cell beyond the output pin, and the minimum output delay is the latest
  hold requirement there with its sign turned.
- The bits of a port take the worst of their values, and a block with
  several instances takes the worst over all of them.
- Values are rounded to 0.1 ps towards the tighter check.

The clock ports and ``rst_ni`` keep the flat budget. The reset net is not
buffered before placement, so its arrival after synthesis (above 32 ns) says
nothing of the layout. A port with no timed path beyond its pin keeps the
flat budget as well. The budgets are written to ``syn/budget/<unit>.sdc``
with the commit of the synthesized RTL, and ``syn/constraint.sdc`` reads the
file of the unit being laid out through ``LNT_BUDGET_SDC``. They must be
generated again after any change to the RTL of a unit or of its neighbours.

Only the maximum delays of a budget are used. The minimum delays are
arrivals on an ideal clock before placement, which leave out the clock tree
in front of the launching flop. Laid out alone with its own clock tree,
``lnt_occ_buf`` then needed a hold margin of 350 ps at its macro pins that
the full design never sees, and clock tree synthesis stopped at its buffer
limit. ``syn/constraint.sdc`` therefore sets the flat minimum of 20% again
after reading a budget.

A budget taken this way gives each unit the whole slack of every path that
crosses its boundary. Two units that meet at a port can each use that slack
in their own layout, so the sum is checked only by the full-design timing of
``make synth-small`` before placement. No layout of the whole design was made.

8 Verification Model of the Contexts
====================================

The bit-accurate model (``dv/model/lnt_model.py``) holds the state of every
context apart: enable, quota, staging root slot, weight sets, ring registers,
discard counter and header sequence number. Occasions are held as queue
entries and are told apart by entry, never by tag. The model is not cycle
accurate. It applies events in the order in which the scenario gives them,
and the stream side follows the order of the beats.

An occasion enters the processing order when its ingress outcome is decided,
at its TLAST beat, at the beat that drops it, at the first beat of the
packet that makes it MISSING_DATA, or at the abort that removes it. An abort
is a register write whose cycle against the stream the model knows only
when the scenario has waited for the source, so its occasion carries no
place in the cross-context order unless the scenario marks it as ordered.

The writer's service rule of section 5.3 of the interface specification is
modelled at the level of whole reports (``ReportWriter``). The top-level
expectations give the exact records of every ring in push order and, for
contexts whose ring never waits, never halts and is never disabled, the
place of each report in the processing order. The case-file lines are given
in the docstring of ``dv/stim/scenarios.py``.

The rules below are not fixed by the specification and were chosen for the
model and the stimulus.

* A context reset ends every uncommitted occasion of its context. Where a
  report of the context can commit just before the reset takes effect, the
  scenario names it, and the testbench then accepts the report or its
  absence. Every other report of the context must never appear.
* A stimulus that resets a context in a processing phase holds WREADY
  during the reset, so that no report of that context can commit between
  the chosen cycle and the reset.
* The detection set places occasion ``i`` of a shard in context ``i mod 4``.
  Its draws are unchanged, and its reports differ from the one-context set
  only in the header sequence number, which counts per context.
* A one-context case writes QUOTA[1..3] as 0 and QUOTA[0] as 16 before its
  ring setup, and its refused pushes with reason DISABLED clear the global
  CTRL.ENABLE, which never discards a packet.
