================================
Lunette-PRACH Interface
================================

Lunette-PRACH is a PRACH receiver with interference rejection combining. It
takes the frequency-domain samples of one PRACH occasion on AXI4-Stream,
estimates the spatial disturbance covariance, whitens every subcarrier vector
with its Cholesky factor, correlates the result against host-programmed
Zadoff-Chu roots through an inverse FFT and writes one report per occasion into
a ring in system memory over AXI4. An optional beam-domain front end forms up
to ``NUM_STREAMS`` beams from up to 64 antenna ports with weights written by
the host, and the rest of the block then treats the beams as its streams. The
host queues occasion descriptors and reads status over APB4. The block is
shared in time by up to four cell contexts, each with its own register page,
descriptors, report ring and weight sets, which are processed through one
datapath. This document specifies everything that is seen at the ports and
registers, including the exact arithmetic, so that the block can be verified
without its RTL.

1 Ports
=======

The block has one clock and one reset. The top-level parameters are given in
the following table.

============== ========= ==================================================
Parameter      Default   Meaning
============== ========= ==================================================
NUM_STREAMS    16        Receive streams of the build, 16 (large) or 4 (small)
NUM_CONTEXTS   4         Cell contexts, 1, 2 or 4 (4 in both shipped builds)
AXI_ADDR_W     40        AXI4 address width, 33 to 64
============== ========= ==================================================

The ports are listed in the following table. All signals are synchronous to
``clk_i`` and active high unless their name ends in ``_n`` or ``_ni``.

================== ====== ========== ===========================================
Port               Dir    Width      Description
================== ====== ========== ===========================================
clk_i              in     1          Clock, 425 MHz in the reference flow
rst_ni             in     1          Asynchronous reset, active low
test_en_i          in     1          Test mode: clock gates open, reset synchronizer bypassed
s_axis_tvalid_i    in     1          Sample stream valid
s_axis_tready_o    out    1          Sample stream ready
s_axis_tdata_i     in     128        Four IQ samples
s_axis_tuser_i     in     24         Stream or port, symbol, occasion tag, exponent and context
s_axis_tlast_i     in     1          Last beat of an occasion
psel_i             in     1          APB4 select
penable_i          in     1          APB4 enable
pwrite_i           in     1          APB4 write
paddr_i            in     15         APB4 byte address
pwdata_i           in     32         APB4 write data
pstrb_i            in     4          APB4 write strobes
pprot_i            in     3          APB4 protection, ignored
prdata_o           out    32         APB4 read data
pready_o           out    1          APB4 ready
pslverr_o          out    1          APB4 error
m_axi_awid_o       out    4          Write address ID, always 0
m_axi_awaddr_o     out    AXI_ADDR_W Write address
m_axi_awlen_o      out    8          Burst length minus one
m_axi_awsize_o     out    3          Always 4 (16 bytes)
m_axi_awburst_o    out    2          Always INCR
m_axi_awcache_o    out    4          Always 0011
m_axi_awprot_o     out    3          Always 000
m_axi_awvalid_o    out    1          Write address valid
m_axi_awready_i    in     1          Write address ready
m_axi_wdata_o      out    128        Write data, one record per beat
m_axi_wstrb_o      out    16         Always all ones
m_axi_wlast_o      out    1          Last beat of a burst
m_axi_wvalid_o     out    1          Write data valid
m_axi_wready_i     in     1          Write data ready
m_axi_bid_i        in     4          Write response ID
m_axi_bresp_i      in     2          Write response
m_axi_bvalid_i     in     1          Write response valid
m_axi_bready_o     out    1          Write response ready
irq_o              out    1          Level interrupt
================== ====== ========== ===========================================

The block has no read channels on its manager port. The AXI4 interconnect and
the memory behind it must be reset together with the block.

2 Sample Stream
===============

2.1 Beats and Rows
------------------

Every beat carries four consecutive subcarriers of one stream (one port in
beam mode) in one symbol.
Sample ``j`` (0 to 3) occupies ``s_axis_tdata_i[32j+31:32j]``, with the
in-phase part in the lower 16 bits and the quadrature part in the upper 16 bits,
both two's complement. The sideband fields are given in the following table.

============ ======== ==========================================================
TUSER bits   Field    Meaning
============ ======== ==========================================================
[3:0]        stream   Stream index
[7:4]        symbol   PRACH symbol index
[15:8]       tag      Occasion tag
[19:16]      exponent Unsigned block exponent of the resource block, value = m x 2^e
[21:20]      port     Port index bits 5:4 in beam mode (section 2.4), ignored in direct mode
[23:22]      context  Cell context of the occasion (section 5.9)
============ ======== ==========================================================

In beam mode the port index of a beat is ``{TUSER[21:20], TUSER[3:0]}``, and
in direct mode TUSER[21:20] has no effect.

A row holds the samples of one stream in one symbol over the whole PRACH
allocation, aligned to resource blocks. A row is 36 beats (144 subcarriers)
for LRA 139 and 216 beats (864 subcarriers) for LRA 839, so every beat lies in
one resource block and carries that block's exponent. The beats of a row are
contiguous and in subcarrier order. Rows may arrive in any order. The
Zadoff-Chu sequence occupies subcarriers ``kbar`` to ``kbar + LRA - 1`` of the
row, where ``kbar`` is a descriptor field. All other subcarriers are guard
subcarriers, the preamble-free bins of the row: subcarriers 0 to ``kbar - 1`` and
``kbar + LRA`` to the end of the row, 5 per row for LRA 139 and 25 per row for
LRA 839 at every ``kbar``. Their values are accepted and stored. With the
sequence covariance source (section 3.1) they are never used, and every result
is independent of them apart from the saturated beat count of section 2.2.
With the preamble-free source the covariance of section 7.2 is taken over them
and over nothing else, and every other result is independent of them apart
from the stream exponent and the saturated beat count of section 2.2.

An occasion is one packet: all its rows, with the same tag and context on
every beat, ending with TLAST on the last beat. The source must send the
occasions of a context whole and in the order in which that context's
descriptors were pushed. Packets of different contexts may follow one another
in any order.

2.2 Storage Format
------------------

Every beat is stored as one 128-bit buffer word holding four 15-bit I and Q
mantissas and one 5-bit word exponent. The fit set of the beat is the set of
mantissas that decide its storage. If every mantissa of the fit set lies in
[-16384, 16383], each part ``v`` of the beat is stored as ``sat15(v)`` and the
word exponent equals the TUSER exponent. Otherwise each part becomes
``sat15(rnd(v, 1))`` and the word exponent is the TUSER exponent plus one. The
operators are defined in section 7.1.

The fit set and the stream exponent depend on the covariance source of the
occasion's descriptor, as given in the following table. The stream exponent
``E_a`` of stream ``a`` is the largest word exponent over the words of that
stream in the occasion that the table names.

=============== ================================================ ===================================================
Source          Fit set of a beat                                Words that set the stream exponent
=============== ================================================ ===================================================
Sequence        I and Q of the beat's sequence subcarriers       Words holding at least one sequence subcarrier
Preamble-free   All eight mantissas of the beat                  Every word of the stream
=============== ================================================ ===================================================

With the sequence source, a beat without a sequence subcarrier has an empty fit
set and is stored with its TUSER exponent, and the stored values of guard
subcarriers are meaningless, so every later unit reads them as zero. This is
the storage of the first release, unchanged. With the preamble-free source
every stored value is faithful, and a guard-only resource block hotter than
every sequence resource block sets the stream exponent, so it is aligned
without clipping.

The aligned value of a mantissa ``m`` in a word with exponent ``e`` of stream
``a`` is ``rnd(m, E_a - e)``. Every unit works on aligned values. With the
sequence source ``E_a - e`` can be negative for a word without a sequence
subcarrier, whose values every unit treats as zero.

A beat is counted as saturated when its TUSER exponent is 15 and one of its
eight mantissas is -32768 or 32767. Saturated beats are processed normally, and
the count is reported.

2.3 Occasion Matching and Malformed Streams
-------------------------------------------

The first beat of a packet is matched against the descriptors of its context
(TUSER[23:22]) that wait for data, that is, accepted descriptors of that
context whose packet has not yet started. The packet belongs to the oldest
waiting descriptor of the context with the same tag. Every waiting descriptor
of the context older than that one is completed with status ``MISSING_DATA``.
Descriptors of other contexts are never compared. If no waiting descriptor of
the context has the tag, the packet is discarded, the context's ``DISCARDS``
counter is incremented and its ``IRQ_STATUS.DISCARD`` is set. The descriptors
stay waiting in that case, so a corrupted tag costs only its own occasion. The
host can remove a descriptor whose data will never arrive with an abort. A
packet of a context whose ``CTRL.ENABLE`` is 0 or that is resetting (section
5.9) is discarded and counted in the same way, whatever its tag. A packet
whose context number is ``NUM_CONTEXTS`` or more is discarded, the global
``DISCARDS`` counter is incremented and the global ``IRQ_STATUS.DISCARD`` is
set. The host must give the descriptors of one context that are queued at the
same time distinct tags. Tags of different contexts may be equal, because
inside the block an occasion is identified by its queue entry, never by its
tag.

A packet that is discarded, or whose occasion is dropped, is discarded up to
and including the first beat with TLAST, or up to the first beat whose tag or
context differs from the packet's, whichever comes first. A beat with a
different tag or context is treated as the first beat of a new packet.

The ingress checks every packet as listed in the following table. The checks
are made beat by beat, and the first that fails, in table order, sets the
status, except that a beat with the packet's tag and context after every row
was received is always OVERRUN. A beat with another tag or context is never
part of the open packet, so it gives TRUNCATED even when every row was
received.

================= =============================================================
Status            Condition
================= =============================================================
ROW_RANGE         stream index at or above the descriptor's stream count, or symbol index at or above its symbol count
ROW_LENGTH        stream or symbol changes before the row is complete, or TLAST inside a row
ROW_DUP           a row starts that was already received in this packet
OVERRUN           a beat arrives after every row was received and TLAST was not seen
ROWS_MISSING      TLAST at the end of a row while rows are missing
TRUNCATED         a beat with another tag or context arrives inside an open packet without error
TIMEOUT           no beat is accepted for TIMEOUT cycles inside an open packet
================= =============================================================

A dropped occasion releases its buffer half and receives an error report in
its place in the report order, with the saturated beats counted up to and
including the failing beat (for TRUNCATED, up to the last beat of the packet).
After TRUNCATED the beat with the new tag or context starts the next packet.
After TIMEOUT the rest of the packet is discarded as above. A timeout of zero
disables the check. A packet is open from the acceptance of its first beat,
and only the cycles in which TREADY is high and TVALID is low are counted, so
a cycle in which the block holds TREADY low is never taken for a gap of the
source.

The ingress takes the free buffer half with the lower index when a matched
packet starts. TREADY is driven by a flop, ANDed only with ``rst_ni``, and
never depends on TVALID or TUSER of the same cycle. Every beat is first taken
into an input register and its tag is decided there, so a packet streams at
one beat per cycle. The beat after TLAST is not accepted (TREADY is low)
while the beat with TLAST is in the input register, while no half is free or
while the previous packet is being closed. A first beat that follows a tag
change without TLAST is accepted and waits in the input register instead, and
TREADY falls once one more beat has been taken behind it. A first beat whose
decision would take a queue entry that a context reset freed while its result
was still in the ingress waits in the input register in the same way
(section 5.9). TREADY is low while
the ingress is gated, and a beat offered then is accepted within three cycles
of TVALID rising.

A half is released when the correlator has made its last read of the
occasion, so the next packet can be stored while the previous occasion is
still in detection or waits for room in the ring. An aborted or dropped
occasion releases its half within 64 cycles.

2.4 Beam Mode
-------------

A descriptor with PORTS_LOG2 of zero selects direct mode, in which every row
is one stream, exactly as described above. With PORTS_LOG2 ``k`` from 1 to 6
the occasion is in beam mode. It then has ``P = 2^k`` antenna ports and
``B = 2^STREAMS_LOG2`` beams, and a row holds the samples of one port in one
symbol, with the layout, resource-block alignment and exponents of section
2.1. The block forms every beam

    y_b(k) = sum over p < P of W[b][p] x x_p(k)

with the weights ``W`` of the descriptor's weight set (section 4.3) and stores
the beams in the occasion buffer as the occasion's streams. Every later rule
that names streams (the FIT and FREE_COUNT checks, the covariance, the
whitening, the correlation and the report) applies to the ``B`` beams. The
choice of beams is the host's, and section 11 states the limits of the
method.

The checks of section 2.3 apply in beam mode with the port index in place of
the stream index, as given in the following table. The other checks are
unchanged.

================= =============================================================
Status            Condition in beam mode
================= =============================================================
ROW_RANGE         port index at or above ``P``, or symbol index at or above SYMBOLS
ROW_LENGTH        port or symbol changes before the row is complete, or TLAST inside a row
ROW_DUP           a row starts whose symbol and port were already received in this packet
OVERRUN           a beat arrives after all SYMBOLS x ``P`` rows were received and TLAST was not seen
ROWS_MISSING      TLAST at the end of a row while fewer than SYMBOLS x ``P`` rows were received
================= =============================================================

In beam mode TREADY is low inside a packet in every other cycle and for a few
cycles at the start of each row, so the TIMEOUT check counts only the cycles
of an open packet in which TREADY is high and TVALID is low. The count starts
again at every accepted beat. A packet from a source that never lowers TVALID
therefore never times out, whatever the TIMEOUT value. Direct mode keeps the
rule of section 2.3.

The ingress accepts at most one beam-mode beat every two cycles. From a source
that never lowers TVALID, a beam-mode packet of ``R`` rows and ``Q`` beats is
accepted within ``2 x Q + 6 x R + 50`` cycles of its first beat. The saturated
beat count of section 2.2 counts the port beats of the packet by the rule
given there and stops at 8,191.

A beam-mode half is handed to processing, or released after a drop or an
abort, only after the last buffer write of the occasion has been made, so no
write of an occasion reaches a half that a later packet has taken. For a
packet that passes, ends as TRUNCATED or is dropped at a beat, the beam
datapath drains to that point at most 18 cycles after the beat that decides
the outcome is accepted.

2.5 Beam Accumulation
---------------------

The beams are accumulated in place in the occasion buffer in the order in
which the rows arrive. Beat ``j`` of the row of port ``p`` in symbol ``s``
updates word ``j`` of the row of every beam ``b`` of symbol ``s``, that is
buffer row ``s x B + b`` in the placement of the architecture's occasion
buffer. Let ``e`` be the TUSER exponent of the beat and ``(x_r, x_i)`` one of
its four samples, and let ``(w_r, w_i)`` be ``W[b][p]`` (Q1.15, section 4.3).
The product is taken at the beat's exponent:

    c_r = w_r x x_r - w_i x x_i,     c_i = w_r x x_i + w_i x x_r,
    P_r = rne(c_r, 15),              P_i = rne(c_i, 15).

Each part of ``P`` lies in [-65535, 65536], so it needs 18 bits. The first row of symbol ``s`` to
arrive writes its words without reading the buffer, with ``T = P`` and
``E = e``. Every later row of the symbol reads the stored word, with
mantissas ``S`` and word exponent ``e_w``, brings both sides to the larger
exponent so that only the smaller side is rounded, and adds them:

    E = max(e_w, e),
    T = rne(S, E - e_w) + rne(P, E - e)   for each of the eight parts.

The fit step then stores the word. With the fit set of section 2.2 (the I and
Q of the word's sequence subcarriers for the sequence source, all eight parts
for the preamble-free source),

    h = max(0, max over the fit set of sbl(T) - 15),

each of the eight parts is stored as ``sat15(rne(T, h))`` and the word
exponent is ``E + h``. A word with an empty fit set is stored with ``h = 0``.

Every rounding of the accumulation rounds half to even. Rounding half up
would bias every shift by one bit by a quarter of a last place on average, and
a word can take such a shift at each of its up to 64 steps, with the same sign
in every beam. For ``n >= 1``

    rne(v, n) = fl(v + 2^(n-1) - 1 + v[n], n),

where ``v[n]`` is bit ``n`` of ``v`` in two's complement, which is the least
significant bit of ``fl(v, n)``. The sum needs one bit more than ``v``. For
``n = 0`` the value is passed unchanged, ``rne(v, 0) = v``. The result is
``fl(v, n)`` when the discarded bits ``n-1`` to 0 are below one half (bit
``n-1`` clear), ``fl(v, n) + 1`` when they are above one half (bit ``n-1`` set
and a lower bit set), and whichever of the two is even at exactly one half.
For example ``rne(5, 1) = 2``, ``rne(7, 1) = 4``, ``rne(-3, 1) = -2``,
``rne(-1, 1) = 0``, ``rne(6, 2) = 2`` and ``rne(10, 2) = 2``.

A word exponent never falls during the accumulation, and it never exceeds
24 (15 from TUSER, 2 for a complex product at full scale, 6 for 64 ports and
1 for rounding). The stream exponent ``E_b`` of beam ``b`` is the largest word
exponent, after the last row of the packet, over the words of beam ``b`` that
the table of section 2.2 names for the covariance source. Every later unit
sees the beams exactly as it sees stored streams in direct mode.

With IRC bypass or in fallback the whitened word exponent ``E_i + h`` of
section 7.5 is held in 5 bits and is taken modulo 32, so a beam must keep its
stream exponent below 24 there. Only 64 ports at TUSER exponent 15, at full
scale and in phase under full-scale weights reach 24. Weights of unit norm per
beam, as in the beam study, keep a beam about three exponent steps lower.

Because every partial sum is rounded, the stored beams depend on the order in
which the port rows arrive, and only ``x_p`` of one row enters each step.
Weights of zero give a beam of zero mantissas at the exponent of its rows.

3 Descriptors
=============

3.1 Fields
----------

The host writes the descriptor fields into the staging registers of a context
page and the root list into that context's staging root slot, then writes
``CMD.PUSH`` of the same page. Every context has its own staging registers and
staging root slot, so the drivers of several cells can stage descriptors at
the same time. The fields are given
in the following table.

============ ====== =============================================================
Field        Bits   Meaning
============ ====== =============================================================
TAG          8      Occasion tag matched against TUSER
LRA          1      0 for LRA 139 (256-point transform), 1 for LRA 839 (1024-point)
KBAR         5      First sequence subcarrier in the row
STREAMS_LOG2 3      Stream count 2^n, streams 0 to 2^n-1 are sent
SYMBOLS      4      Symbol count
NCOH         4      Symbols per coherent group
GROUPS       4      Group count, SYMBOLS = NCOH x GROUPS
ROOTS        7      Number of roots in the root list
NCS          10     Cyclic shift step, 0 means LRA (one shift per root)
SHIFTS       7      Cyclic shifts per root
PREAMBLES    7      Number of preambles searched
THRESHOLD    16     Detection threshold relative to the noise floor, unsigned Q8.8
WINDOW       4      Half width of the peak window in bins
LOAD         15     Diagonal loading, unsigned Q1.15 of the normalized covariance
RETRY_LOAD   15     Loading added on the retry, unsigned Q1.15
COV_SRC      1      Covariance source, 0 for the sequence subcarriers, 1 for the preamble-free bins
CS_SET       2      Cyclic-shift set, 0 unrestricted, 1 restricted type A, 2 restricted type B
PORTS_LOG2   3      0 for direct mode, ``k`` of 1 to 6 for beam mode with 2^k ports (section 2.4)
WSET         1      Weight set of a beam-mode occasion
ROOT[i]      10     Physical root index u of list entry i
============ ====== =============================================================

The configuration registers ``CFG`` and ``TIMEOUT`` of the context page are
sampled at the push and travel with the descriptor. A later write to them
never affects an accepted descriptor.

3.2 Push Checks
---------------

A push is rejected, with no report, when one of the conditions in the following
table holds. The first matching reason in table order is stored in
``PUSH_RESULT`` and ``IRQ_STATUS.PUSH_REJECT`` is set. An accepted push sets
``PUSH_RESULT.ACCEPTED`` and takes the staging root slot. A push is decided
in the cycle after its access phase. The result is visible two cycles after
the access phase of the push write, so an APB transfer that follows the push
write without an idle cycle can still read the previous result.

====== ============ ===============================================================
Reason Name         Condition
====== ============ ===============================================================
1      QUEUE_FULL   16 descriptors of all contexts, or QUOTA descriptors of the context, are accepted and not yet reported
2      DISABLED     ``CTRL.ENABLE`` of the global page or of the context page is 0, or the context is resetting
3      KBAR         KBAR above 5 for LRA 139 or above 25 for LRA 839
4      STREAMS      2^STREAMS_LOG2 above NUM_STREAMS
5      SYMBOLS      SYMBOLS is 0 or above 12, NCOH is 0, or NCOH x GROUPS differs from SYMBOLS
6      FIT          ceil(SYMBOLS x 2^STREAMS_LOG2 / NUM_STREAMS) x row beats above 432
7      ROOTS        ROOTS is 0 or above 64, or an entry below ROOTS was not written since the last accepted push or ``CMD.RESET`` of the context, or holds u of LRA or more
8      SHIFTS       CS_SET is 0, and SHIFTS is 0, NCS is above LRA or SHIFTS x NCS' is above LRA, where NCS' is LRA when NCS is 0
9      PREAMBLES    PREAMBLES is 0 or above 64, or CS_SET is 0 and PREAMBLES is above ROOTS x SHIFTS
10     LOAD         LOAD above 16384 or LOAD + RETRY_LOAD above 16384
11     TAG          TAG equals the TAG of an accepted descriptor of the same context whose report is not yet committed
12     FREE_COUNT   COV_SRC is 1 and F x SYMBOLS is below 2 x 2^STREAMS_LOG2, where F is 5 for LRA 139 and 25 for LRA 839
13     CS_SET       CS_SET is 3, or CS_SET is 1 or 2 and LRA is 139, NCS is below 15 or above 839, or NCOH is above 1
14     BEAM         PORTS_LOG2 is not 0, and it is 7 (above 64 ports), or 2^PORTS_LOG2 is below 2^STREAMS_LOG2, or ``WSTATUS.READY`` of the context's set WSET is 0
====== ============ ===============================================================

A context that is resetting refuses every push with DISABLED, also when the
queue or its quota is full, so for a resetting context DISABLED is checked
ahead of QUEUE_FULL. A ROOT write whose access phase follows that of
``CMD.RESET`` counts for the next push of the context, also while
``RESETTING`` is 1, and the ROOT writes before it are forgotten.

An accepted descriptor waits for data from the third cycle after the access
phase of its push. A first beat is judged in the cycle after it is accepted,
or later if it waits in the input register (section 2.3), so a first beat
accepted two or more cycles after the access phase of an accepted push is
always matched against the new descriptor.

The FIT rule admits 12 symbols of LRA 139 at the full stream count of either
build. For LRA 839 it admits SYMBOLS x 2^STREAMS_LOG2 up to 2 x NUM_STREAMS,
that is 2 symbols at full stream count, 4 on half of the streams, and so on up
to 12 symbols.

The FREE_COUNT rule asks for at least twice as many preamble-free vectors as
streams. ``F x SYMBOLS`` is the free vector count of the occasion, because every
row holds ``F`` free subcarriers. At 16 streams LRA 139 needs 7 symbols or more
(a 12-symbol B4 occasion has 60 free vectors) and LRA 839 needs 2. At 4 streams
LRA 139 needs 2 symbols and LRA 839 one.

The CS_SET rule admits the restricted sets of section 7.11 for LRA 839 only,
with NCS of at least 15, the smallest restricted value of the standard's
tables, which keeps a root below 19 zones. A restricted set needs NCOH of 1,
because coherent combining cancels a high-speed user: at an offset of ``e``
subcarrier spacings consecutive symbols differ in phase by ``2 pi e``, so two
symbols cancel at ``e = 1.5``. Every symbol of a restricted-set occasion is
its own group and the symbols add in power in the profile. A restricted set
takes its shift count per root from section 7.11, so SHIFTS is ignored and
the ROOTS x SHIFTS bound does not apply.

The BEAM rule admits a beam-mode push only with at least as many ports as
beams and with a weight set that the host has declared ready (section 4.3).
A push with PORTS_LOG2 of zero ignores WSET.

The TAG rule keeps the tags of the queued descriptors of one context
distinct, which the ingress matching of section 2.3 and the abort of section
5.2 rely on. The descriptor whose report is being written counts as queued
until the producer index of its ring has moved past its report.

The QUEUE_FULL rule shares the 16 queue entries between the contexts. QUOTA
of a context is set in the global page (section 4.2), where the software of
one cell cannot raise its own share. The count of a context holds its
accepted descriptors whose report is not committed, whatever their state, so
a context whose ring is stuck holds at most QUOTA entries.

4 Registers
===========

4.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. The completer
decodes a transfer in its setup phase and drives PREADY and PSLVERR from
flops in the access phase, and PRDATA from the OR of two flops, so it inserts
no wait state. The one exception
is a transfer whose setup phase falls into reset, described in section 5.7. A
transfer to an unmapped or unaligned address, or a write to a read-only
register, completes with PSLVERR and has no effect. Writes honor PSTRB byte by
byte, and a write to a WO register takes the bytes not strobed as zero.
Reserved bits read as zero. W1C bits are cleared by writing one. WO registers
read as zero.

4.2 Map
-------

The register space is divided into pages of 4 KB. Page 0, at byte address
0x0000, is the global page. Context ``c`` has its own page ``c + 1`` at
``0x1000 x (c + 1)``, so that an MMU can give the software of one cell its
own context alone. A transfer to a page above ``NUM_CONTEXTS``, or to an
offset that its page does not map, completes with PSLVERR. The global page is
given in the following table.

======= ============== ====== ============ ==========================================================
Offset  Name           Access Reset        Fields
======= ============== ====== ============ ==========================================================
0x000   ID             RO     0x4C4E5450   Block identifier
0x004   CAPS           RO     see fields   [7:0] version 5, [12:8] NUM_STREAMS, [20:16] queue depth 16, [23:21] NUM_CONTEXTS, [31:24] largest port count 64
0x008   CTRL           RW     0            [0] ENABLE
0x010   STATUS         RO     0x1          [0] IDLE, [8:4] QUEUE_COUNT of all contexts, [9] WRITER_BUSY
0x014   IRQ_STATUS     W1C    0            [3] DISCARD
0x018   IRQ_ENABLE     RW     0            Same bits as IRQ_STATUS
0x01C   IRQ_SUMMARY    RO     0            [c] context ``c`` has an enabled status bit set, [8] the global page has one
0x020   QUOTA[c]       RW     see text     [4:0] queue quota of context ``c`` at 0x020 + 4c, for ``c`` below NUM_CONTEXTS
0x060   DISCARDS       RO     0            [15:0] packets of a context number at or above NUM_CONTEXTS, saturating
0x080   GATED[0..12]   RO     0            [31:0] gated cycles of power domain n at 0x080 + 4n, wrapping
======= ============== ====== ============ ==========================================================

Every context page has the registers of the following table at the same
offsets. ID and CAPS repeat the global values, so the driver of one cell can
identify the block from its own page.

======= ============== ====== ============ ==========================================================
Offset  Name           Access Reset        Fields
======= ============== ====== ============ ==========================================================
0x000   ID             RO     0x4C4E5450   Block identifier
0x004   CAPS           RO     see fields   Same as the global CAPS
0x008   CTRL           RW     0            [0] ENABLE, [1] RING_ENABLE
0x00C   CMD            WO     0            [0] PUSH, [1] ABORT, [2] RESUME, [3] RESET, [15:8] ABORT_TAG
0x010   STATUS         RO     0x1          [0] IDLE, [1] RING_FULL, [2] HALTED, [3] QUEUE_FULL, [8:4] QUEUE_COUNT, [9] WRITER_BUSY, [10] RESETTING
0x014   IRQ_STATUS     W1C    0            [0] REPORT, [1] PUSH_REJECT, [2] OCC_ERROR, [3] DISCARD, [4] ABORT_MISS, [5] BUS_ERROR, [6] RING_FULL, [7] RING_CFG
0x018   IRQ_ENABLE     RW     0            Same bits as IRQ_STATUS
0x01C   PUSH_RESULT    RO     0            [0] ACCEPTED, [7:4] reject reason, [15:8] TAG of the last push
0x020   DESC0          RW     0            [7:0] TAG, [8] LRA, [13:9] KBAR, [16:14] STREAMS_LOG2, [20:17] SYMBOLS, [24:21] NCOH, [28:25] GROUPS, [29] COV_SRC, [31:30] CS_SET
0x024   DESC1          RW     0            [6:0] ROOTS, [16:7] NCS, [23:17] SHIFTS, [30:24] PREAMBLES
0x028   DESC2          RW     0            [15:0] THRESHOLD, [19:16] WINDOW, [22:20] PORTS_LOG2, [23] WSET
0x02C   DESC3          RW     0            [14:0] LOAD, [30:16] RETRY_LOAD
0x030   CFG            RW     0            [0] IRC_BYPASS, sampled at push
0x034   TIMEOUT        RW     0            [19:0] cycles without a beat inside a packet, sampled at push
0x040   RING_BASE_LO   RW     0            [31:4] ring base address bits 31:4, bits 3:0 read as zero
0x044   RING_BASE_HI   RW     0            [AXI_ADDR_W-33:0] ring base address bits above 31
0x048   RING_SIZE      RW     0            [19:0] ring size in records
0x04C   RING_PROD      RO     0            [19:0] producer index
0x050   RING_CONS      RW     0            [19:0] consumer index
0x060   DISCARDS       RO     0            [15:0] packets of the context discarded (section 2.3), saturating
0x070   WADDR          RW     0            [3:0] BEAM, [9:4] PORT, [10] SET, weight address of section 4.3
0x074   WDATA          RW     0            [15:0] I, [31:16] Q of weight W[BEAM][PORT] of SET
0x078   WCMD           WO     0            [0] READY0, [1] READY1, declare weight set 0 or 1 ready
0x07C   WSTATUS        RO     0            [0] READY0, [1] READY1, [2] LOCK0, [3] LOCK1
0x0C0   WWRITTEN[0..3] RO     0            [31:0] written flags of set s, ports 32h to 32h + 31, at 0x0C0 + 4 (2s + h)
0x100   ROOT[0..63]    WO     0            [9:0] root u of staging list entry n at 0x100 + 4n
======= ============== ====== ============ ==========================================================

Each ``QUOTA`` resets to ``16 / NUM_CONTEXTS``. A ``QUOTA`` write that would
make the quotas of all contexts add up to more than 16 completes with PSLVERR
and has no effect, so every context can always have the share that its quota
gives it. A quota may be written below the context's present count. The
context's pushes are then refused with QUEUE_FULL until its count falls
below the quota, and its accepted descriptors are unaffected. A quota of zero
refuses every push of the context.

The global ``STATUS.IDLE`` is 1 when no descriptor of any context is queued,
no packet is open, no occasion is in processing and the report writer holds
no report. ``STATUS.IDLE`` of a context page is 1 when the context has no
descriptor that is accepted and not yet reported, no open packet, and is not
resetting. ``STATUS.QUEUE_FULL`` of a context is 1 while the queue holds 16
descriptors or the context holds QUOTA or more, which is when a push of the
context is refused with QUEUE_FULL. It keeps showing the queue and the quota
while the context is resetting, although a push is then refused with DISABLED.
``STATUS.WRITER_BUSY`` of a context page is 1 while a report of that context
is being written or is held halted, and in the cycle after each commit of the
context. It is also 1 while the context's ring is enabled and its oldest
uncommitted report is complete and waits for the writer, whether for room or
for the reports of other contexts, so it never falls between two complete
reports. The global ``STATUS.WRITER_BUSY`` is 1 while the report writer has a
write of any report outstanding or holds a halted report.
``STATUS.RING_FULL`` of a context is 1 while the oldest uncommitted report of
the context is complete and waits for room in its ring.

``STATUS`` is read with the events of its setup cycle applied. The
``QUEUE_COUNT``, ``QUEUE_FULL`` and ``IDLE`` of a context count an accepted
push from the cycle in which ``PUSH_RESULT`` shows it, and a committed report
leaves them in the cycle in which ``IRQ_STATUS.REPORT`` and ``RING_PROD``
show it. The global ``QUEUE_COUNT`` follows the same rule. The global
``IDLE`` is registered, so it shows a change of the queue one cycle after the
global ``QUEUE_COUNT`` does.

The global ``CTRL.ENABLE`` and the ``CTRL.ENABLE`` of a context must both be
1 for a push of the context to be accepted. Clearing either never affects an
accepted descriptor. While the ``CTRL.ENABLE`` of a context is 0, its packets
are discarded (section 2.3).

``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` of a context may be
written only while its ``CTRL.RING_ENABLE`` is 0 or its ``STATUS.HALTED`` is
1. A write at any other time completes with PSLVERR and has no effect. While
they may be written, a ``RING_SIZE`` write that would leave a value below 66
is refused. It completes without PSLVERR, leaves the register unchanged and
sets ``IRQ_STATUS.RING_CFG``, so the size is never below 66 once it has been
written, whether the writer is idle or halted. Setting ``CTRL.RING_ENABLE``
while ``RING_SIZE`` is below 66 (as after reset) or the ring would cross the
top of the address space leaves the bit at 0 and sets ``IRQ_STATUS.RING_CFG``.
Clearing ``CTRL.RING_ENABLE`` is honored only while ``STATUS.WRITER_BUSY`` of
the context is 0 in the access phase of the write. ``RING_CONS`` must hold a
value below ``RING_SIZE``. Enabling the ring resets ``RING_PROD`` to zero and loads the writer's
consumer copy of the context.

A ROOT write with u of 0 or above 838 completes with PSLVERR and is not stored.

4.3 Weight Sets
---------------

Every context holds two weight sets of its own, reached only through the
weight registers of its page, and a beam-mode occasion uses the set WSET of
its own context. Each context also has its own ``WADDR``, staging register,
written flags, ready bits and locks, so the rules of this section apply to
every context separately, and the drivers of several cells can rewrite
their weights at the same time. Each set has 64 ports of ``NUM_STREAMS`` complex
weights, with the in-phase part in the lower 16 bits and the quadrature part
in the upper 16 bits of a word, both Q1.15 two's complement. A set is stored
one port at a time. The host writes the ``NUM_STREAMS`` weights of a port in
beam order through ``WDATA`` into a staging register, and the write of beam
``NUM_STREAMS - 1`` stores the whole staging register as port PORT of set SET,
sets the written flag of that set and port, and clears the staging register.
The BEAM field of ``WADDR`` has ``log2(NUM_STREAMS)`` bits, and its upper bits
are reserved. A weight of a beam that was not written since the last store is
zero, and a port whose written flag is 0 reads as zero in every weight and
enters beam forming as zero. Reset clears the written flags, the staging
register and the ready bits, so nothing depends on the content of the weight
memory after reset.

Every ``WDATA`` access, read or write, that completes without PSLVERR
increments ``WADDR`` by one: BEAM first, carrying into PORT and then into SET,
and from the last beam of port 63 of set 1 to zero. A ``WDATA`` write puts its
bytes, by PSTRB, into entry BEAM of the staging register and leaves the other
bytes of the entry as they are. A ``WDATA`` read returns the stored weight at
``WADDR``, not the staging register, and completes with one or two wait
states, because the weight is read from memory. Every other transfer has none.

Each set has a ready bit in ``WSTATUS``. Every ``WDATA`` write to a set clears
its ready bit, and writing one to ``WCMD.READY0`` or ``WCMD.READY1`` sets it. A
beam-mode push whose set is not ready is refused with reason BEAM.

A set is locked from the access phase of a push that names it (a push with
PORTS_LOG2 other than zero and that WSET), whatever the outcome of the push.
A refused push holds its lock until ``PUSH_RESULT`` shows the refusal. An
accepted push holds it until the report of its occasion is committed, or, if
earlier, until the ingress drops the occasion or an abort removes it. The
lock is released in the cycle, or in one cycle of the range, given in the
following table.

===================== ============================================================================================================
Event                 Release cycle
===================== ============================================================================================================
Refused push          The cycle after the access phase of the push, the last before ``PUSH_RESULT`` shows the refusal
Commit                The last cycle in which a read shows the old ``RING_PROD``
Abort                 The third cycle after the setup phase of the ``CMD`` write, in every state of the occasion
MISSING_DATA drop     The (4 + k)-th cycle after the first beat of the next packet is accepted, for the k-th occasion it completes
TIMEOUT or other drop From the fourth to the sixteenth cycle after the cycle in which the count of section 2.4 reaches TIMEOUT, or from the fifth to the eighteenth cycle after the beat that decides any other drop is accepted, as the beam datapath drains. When the count reaches TIMEOUT while the first beat of the packet waits in the input register behind a packet that ended without TLAST (section 2.3), the range ends at the twenty-first cycle. A write decoded after the first cycle of the range and up to its last may be refused or taken
===================== ============================================================================================================

The occasions that one packet completes as MISSING_DATA are counted from 1 in
push order, so a set named by several of them is released with the last.

The ranges of the drops hold while the result of the drop can leave the
ingress at once. Results leave the ingress in the processing order into a
queue of four toward the detector, and an error result waits in that queue
until every occasion ahead of it has finished whitening and the detector has
room for its job. A drop whose result finds the queue full, or waits behind
the stale result of a reset context (section 5.9), is released once its
result has left. That is later than its range and never later than the
commit of the last report that entered the processing order before it. A
first beat held in the input register behind such a result is judged once
the result has left, and a timeout counted while it waits is released in the
same way.

``WSTATUS.LOCKn`` shows the lock. A ``WDATA`` write to a locked set completes
with PSLVERR and changes nothing: the staging register, the weights, the
written flags, the ready bit and ``WADDR`` keep their values. Reads, ``WADDR``
writes and ``WCMD`` are never refused. A beam-mode occasion therefore always
forms its beams from the weights that were ready at its push.

5 Operation
===========

5.1 Occasion Flow
-----------------

An accepted descriptor waits for its packet, is stored in a free half of the
occasion buffer, is processed and is reported. Two occasions can be in
processing at once, one per buffer half. A descriptor leaves the queue when
its report is committed.

An occasion enters the processing order when its ingress outcome is decided:
when its packet ends with TLAST and passes the checks of section 2.3, when the
ingress drops it, or when an abort removes it before any beat of its packet
has arrived. The sequencer and every unit serve occasions in the processing
order, and an occasion that has no data (dropped or aborted before its
packet) takes its place in that order with its error report. Within one
context the processing order is the push order, so each accepted descriptor
yields exactly one report and the reports of a context are committed in the
order of its pushes. Across contexts the processing order is that in which
the outcomes were decided, and nothing else is promised. Two outcomes of
different contexts decided in the same cycle may enter in either order. In
beam mode a packet that ends with TLAST and passes the checks, or that ends as
TRUNCATED, enters only once the beam datapath has drained, at most 18 cycles
after the beat that decides it is accepted (section 2.4). An outcome of
another context decided during the drain therefore enters first. A drop at a
beat and an abort of an open packet enter when they are decided, as in direct
mode. The only exception to one report per descriptor is a reset: ``rst_ni``
ends every descriptor without a report, and a context reset (section 5.9) ends
those of its context.

5.2 Abort
---------

Writing ``CMD.ABORT`` with ``ABORT_TAG`` in a context page aborts the oldest
accepted descriptor of that context whose report has not started, but only if
its tag equals ``ABORT_TAG``. If the tags differ, or no such descriptor
exists, the request is ignored and the context's ``IRQ_STATUS.ABORT_MISS`` is
set. Descriptors of other contexts are never aborted, even with an equal tag.
A report has started once its header record has left the detector. The report
store of section 5.3 has room for the report of every queue entry, so the
header of an occasion leaves the detector as soon as the occasion finishes,
whatever the state of its ring, and an abort of it then misses. The target
can be an occasion that the ingress already dropped or completed as
MISSING_DATA, whose error report then becomes an ABORTED report.

An aborted occasion receives a report with status ``ABORTED`` in its place in
the report order and no detection records. Its buffer half is released within
64 cycles. The work of every other occasion is unchanged. If its packet is open
at the ingress, the rest of the packet is discarded by the rule of section 2.3.
If no beat of it has arrived, the descriptor is removed from the waiting list,
and a later packet with its tag falls under the matching rule.

5.3 Report Ring
---------------

Every context has its own ring, with its own base, size, producer and
consumer index, enable and halt, and the reports of a context are written
into its ring alone. The rules of this section and of section 5.4 apply to
each ring separately. The ring is ``RING_SIZE`` records of 16 bytes at
``RING_BASE``. The writer owns the producer index and the host owns the
consumer index. The ring is
empty when the two are equal, and one slot is always kept empty, so a report
of ``n`` records is written only when ``(CONS - PROD - 1) mod SIZE`` is ``n``
or more. While a report waits for room, ``STATUS.RING_FULL`` is 1 and
``IRQ_STATUS.RING_FULL`` is set once. The minimum size of 66 records holds the
longest report of 65 records.

A report is written in INCR bursts of at most 16 beats that never cross a
4 KB boundary or the end of the ring. The writer keeps up to four bursts
outstanding. The producer index is advanced by the report length, modulo the
ring size, only after every write response of the report has returned OKAY.
``IRQ_STATUS.REPORT`` is then set, and also ``IRQ_STATUS.OCC_ERROR`` when the
report status is not OK.

A consumer index written in the same cycle in which the writer checks the room
is used from the next check. The host sees the new producer index and the
interrupt bit in the same cycle.

Finished reports wait in a report store with room for one report of up to 65
records for each of the 16 queue entries, so the detector never waits for a
ring. A report is complete once the detector has written all its records
into the store. The writer writes one report at a time. Whenever it holds no
report, it takes, among the complete reports that are the oldest uncommitted
report of their context and whose ring is enabled, not halted and has room
for them, the one that entered the processing order first. A report
therefore never passes an earlier report of its own context, and a ring that
is full, halted or disabled holds back only the reports of its own context,
whose entries its quota bounds, never the processing or the reports of
another context. No report is lost. With a single context in use at a quota
of 16 and a ring with room, the reports and the order are those of a block
without contexts.

5.4 Write Errors
----------------

On a SLVERR or DECERR response the writer issues no further address or data
beats beyond the bursts whose addresses were already issued, collects every
outstanding response, sets ``STATUS.HALTED`` and ``IRQ_STATUS.BUS_ERROR`` of
the report's context and keeps the report in the store. The producer index is
not advanced. Only the ring of that context halts. Once the responses are
collected the writer goes on with the reports of the other contexts. While
halted, the ring base and size may be rewritten. Writing ``CMD.RESUME`` in the
context's page clears ``HALTED``, resets ``RING_PROD`` to zero if the base or
size was rewritten, and makes the report eligible again, and the writer
writes it again from its first record when the rule of section 5.3 next
takes it. A resume while the writer is not
halted has no effect. A resume while the rewritten ring would cross the top of
the address space is refused. The writer stays halted and
``IRQ_STATUS.RING_CFG`` is set.

5.5 Interrupt
-------------

``irq_o`` is high while any page, global or context, has a bit of
``IRQ_STATUS`` set together with the same bit of its ``IRQ_ENABLE``.
``IRQ_SUMMARY`` in the global page shows which pages do, one bit per page.

5.6 Collisions
--------------

Where two requests can meet on one register or resource, the outcome is
defined in the following table.

============================================================== ====================================================
Case                                                           Outcome
============================================================== ====================================================
Push while 16 descriptors are queued                           Rejected with QUEUE_FULL, staging slot unchanged
Push while the context holds QUOTA descriptors                 Rejected with QUEUE_FULL, staging slot unchanged
Push decided as a read first shows another context's commit    The commit frees its entry first, so a push refused only for the full queue is accepted
QUOTA write making the quotas add up to more than 16           PSLVERR, no effect
QUOTA write below the count of its context                     Accepted, pushes of the context refused until the count is below it
QUOTA write right after a push of that context                 The push is decided with the quota before the write
CMD write with RESET and PUSH, ABORT or RESUME                 The reset is taken, the push is refused with DISABLED, abort and resume are ignored without status
CMD write with PUSH and ABORT                                  The abort is decided before the push and never takes the pushed descriptor
Push, abort or resume while the context is resetting           Push refused with DISABLED, abort and resume ignored without status
Report of the context committed near its reset                 A commit before the access phase of CMD.RESET sets its bits, which the reset clears. A commit from the access phase on sets no bit (section 5.9). RING_PROD is zero when RESETTING falls
Reset with a burst of the context's report issued              The issued bursts complete on the bus, their responses set nothing, RESETTING stays 1 until the last one
First beat of the context's packet near its reset              A first beat judged from two cycles after the reset's access phase until RESETTING falls is discarded and counted in DISCARDS, also one accepted earlier that waited in the input register. One judged in the access phase or the cycle after is matched as usual and counted only if no waiting descriptor of the context has its tag. No report results either way
First beat near a clear of the context's CTRL.ENABLE           The beat is judged with ENABLE of its judging cycle, so one accepted in or after the access phase of the write, or waiting in the input register until then, is discarded and counted. An open packet is not affected
Weight write to a set locked by a resetting context            PSLVERR until the reset releases the lock, at the latest when RESETTING falls
Two contexts' reports complete, both rings with room           The one that entered the processing order first is written first
Abort in one context, equal tag queued in another              Only the descriptor of the aborting context can be the target
Push decided as a read first shows a commit of its context     The commit frees its entry first, so the push is accepted. Its access phase is one cycle before the first cycle in which a read shows the new RING_PROD
Push with the TAG of that report, decided in that cycle        The commit frees its entry first, so the TAG rule does not reject it
Root write while the running occasion uses a slot              Never the same slot, because the staging slot is free
Abort racing the start of the target's report                  The report start is decided first, so the abort misses and sets ABORT_MISS
Abort racing a phase end of the target                         The occasion is aborted, its later phases never start
Consumer write while the writer checks room                    The check uses the value before the write
Register write during an occasion start                        Sampled values belong to the next push, never to a started occasion
IRQ_STATUS write-one-to-clear with a new event                 The event wins, the bit stays set
Ring registers written while the writer is active              PSLVERR, no effect
Weight write right after a push naming its set                 The set is locked from the push's access phase, PSLVERR, no effect
Beam push while its set is being rewritten                     The set is not ready, the push is refused with BEAM
Weight write decoded in the cycle a lock is released           The release is seen from the next cycle, so PSLVERR. The release range after a drop is in section 4.3
Report commit of one beam occasion, another queued             The set stays locked while any occasion naming it holds its lock
============================================================== ====================================================

5.7 Reset
---------

``rst_ni`` clears every register to the reset value of section 4.2, empties
the descriptor queue without reports, releases both buffer halves and
abandons any write burst, in every context. TREADY, PREADY, AWVALID, WVALID, BREADY and
``irq_o`` are each ANDed with ``rst_ni`` itself, so they fall with ``rst_ni``
without waiting for a clock edge and stay low while it is low, and no port
accepts a transfer. With ``test_en_i`` low, the reset is released inside the
block at the second rising edge of ``clk_i`` after ``rst_ni`` rises. The flops
behind those outputs are held in reset until then, so the outputs stay low. An
APB transfer whose setup phase lies in the first cycle after ``rst_ni`` rises
completes normally, with PREADY low until that release, which adds at most two
wait states. The block has one clock domain, so there is no partial reset
of the logic. A context reset (section 5.9) ends the work of one context and
leaves the block and the other contexts running.

5.8 Power
---------

The block has thirteen clock domains, each behind its own clock gate, and gates
a domain's clock whenever the domain has no work. The sequencer, the power
controller, the APB completer with the interrupt status, the queue pointers
with the push decision and the buffer owner records run on the ungated clock.
``GATED[n]`` counts the cycles in which the clock enable of domain ``n`` was
low, in the order of the following table. The shift planner of the restricted
sets belongs to domain 7. The beam datapath (domain 11) is enabled from the
first beat of a matched beam-mode packet until its last buffer write has
landed, and the ingress datapath then stays enabled until the same point
rather than stopping at TLAST. The weight access domain (domain 12) holds the
weight address, the staging register, the written flags and the ready bits
and is clocked only for weight register accesses and for the weight reads of
a beam-mode packet, so a rewrite of a weight set clocks neither datapath.
Multiplier operands of the beam datapath are held at zero while no beat is in
its pipeline.

== ======================== == ========================
n  Domain                   n  Domain
== ======================== == ========================
0  register bank            7  generator and correlator
1  descriptor store         8  inverse FFT
2  ingress datapath         9  detector
3  occasion buffer          10 report writer
4  covariance accumulator   11 beam datapath
5  Cholesky engine          12 weight access
6  combiner and whitener
== ======================== == ========================

The state of every context is held in the register bank, the report writer
and RAM, so no domain is added for the contexts, and the figure of at least
95% of flip-flops behind a disabled clock enable between occasions holds with
every context and every ring enabled.

5.9 Contexts
------------

The block holds ``NUM_CONTEXTS`` cell contexts. Each context has its own
register page, staging registers and staging root slot, quota, abort, ring,
weight sets, interrupt status and discard counter, and its occasions are
matched, ordered and reported as sections 2.3, 5.1 and 5.3 describe. The
datapath is shared, and the block switches from one context to another at
occasion boundaries at no cost in cycles.

Writing ``CMD.RESET`` in a context page ends the work of that context without
reports, as ``rst_ni`` does for the whole block, and leaves the other
contexts untouched. ``STATUS.RESETTING`` of the context is 1 from the cycle
after the access phase until the reset has ended. The reset takes the
following steps, in no order that software can see.

* The context's ``IRQ_STATUS``, ``PUSH_RESULT`` and ``DISCARDS`` are cleared
  in the cycle after the access phase. From the access phase until
  ``RESETTING`` falls, a report commit, a write response or a full ring of the
  context sets no ``IRQ_STATUS`` bit. While ``RESETTING`` is 1, a push of the
  context is refused with DISABLED and sets ``PUSH_RESULT`` and
  ``IRQ_STATUS.PUSH_REJECT`` as usual, and a packet of the context is
  discarded and counted in ``DISCARDS``. Abort and resume commands of the
  context are ignored and set nothing.
* Its descriptors that wait for data are removed. If its packet is open at
  the ingress, the occasion is ended and the rest of the packet is discarded
  by the rule of section 2.3. In beam mode the buffer writes already in the
  beam pipeline land first.
* Its occasions in processing are abandoned and their buffer halves are
  released. The occasions of other contexts in processing, in the same half
  or the other, continue unchanged.
* Its reports in the store are discarded. A report of the context with a
  write burst already issued keeps its records until the last data beat of
  every issued burst has been sent and the last of their responses has
  returned, and no further burst of it is issued. Those responses set no
  status, keep no report and never move the producer index. A halted report
  of the context is discarded.
* Its weight locks are released, its root staging slot is marked as not
  written, and the sequence number of its reports restarts from zero.
* Its ring is disabled, with ``RING_PROD`` and ``RING_CONS`` at zero and
  ``HALTED`` at 0, and its queue count is zero once the reset has ended.

The configuration of the context is kept: ``CTRL.ENABLE``, the descriptor
staging registers, ``CFG``, ``TIMEOUT``, ``RING_BASE``, ``RING_SIZE``,
``IRQ_ENABLE``, the weights with their written flags and ready bits,
``WADDR`` and the context's ``QUOTA`` in the global page.

``RESETTING`` falls at most 128 cycles after the later of the access phase of
the command and the last write response of a burst of the context that was
issued before the reset. The reset never waits for the source: a packet that
is being discarded is still discarded after the reset has ended, up to its
TLAST or a beat with another tag or context. An APB transfer to the context in
the first cycle after ``RESETTING`` falls sees the reset state above. A push
whose setup phase is in the last cycle in which a read shows ``RESETTING`` at
1, or in a later cycle, is decided normally. The occasions, reports, order and
latency of the other contexts are not changed by the reset, except as the
last paragraph of this section states. ``rst_ni`` still
resets every context.

A push after the reset may reuse the tags of the ended occasions at once,
because the ended occasions no longer take part in matching. A packet of an
ended occasion that is still arriving after the reset has ended is discarded
up to its TLAST even when a new descriptor of the context has its tag.

The result of an ended occasion can still be in the ingress when the reset
ends, where reports of other contexts fill the detector and the result queue
behind it. Its queue entry is then free, but a push is given such an entry
only when no other entry is free. A descriptor in that entry, of any context,
waits until the result has left the ingress, which can take until the
detector has taken the jobs queued ahead of it. Until then a first beat that
matches that descriptor, or a later descriptor of its context, waits in the
input register as in section 2.3, and an abort of that descriptor is decided
afterwards. Its report and its weight lock follow the usual rules. This wait
is the only effect of a reset on another context, and it falls on a
descriptor that found the queue otherwise full.

6 Reports
=========

A report is written into the ring of its own context, and the header does not
name the context. Every report starts with a header record, followed by one detection record per
detected preamble in increasing preamble order. Records are 128 bits, written
little-endian. The header fields are given in the following table.

========== ===================================================================
Bits       Field
========== ===================================================================
[3:0]      kind, 1
[7:4]      status, see the following table
[15:8]     TAG
[31:16]    sequence number of the push, counting accepted pushes of the context from 0 after reset or a context reset
[38:32]    number of detection records
[39]       weight set used, WSET of a beam-mode descriptor, zero in direct mode
[45:40]    flags: [0] input saturation, set when the saturated beat count is above zero, [1] IRC bypass, [2] Cholesky retry, [3] fallback, [4] roots short, [5] whitener saturation
[47:46]    preambles searched, bits 1:0
[60:48]    saturated beat count
[63:61]    preambles searched, bits 4:2
[71:64]    covariance exponent s (signed)
[76:72]    largest whitened word exponent
[77]       covariance source used, COV_SRC of the descriptor
[79:78]    preambles searched, bits 6:5
[103:80]   occasion noise sum mantissa
[109:104]  occasion noise sum exponent
[111:110]  cyclic-shift set used, CS_SET of the descriptor
[127:112]  occasion noise bin count
========== ===================================================================

The occasion noise sum and bin count are defined in section 7.10. The
roots-short flag and the count of preambles searched are defined for the
restricted sets in section 7.11.4 and are zero for the unrestricted set. The
count is split over three bit ranges because the fields of the restricted sets
occupy only bits that are zero in every report of the unrestricted set, which
therefore reads exactly as before. The weight set takes the last free bit of
the header, so the port count of a beam-mode report is not repeated there, and
software finds it in its own descriptor through the sequence number. A
direct-mode report reads exactly as in the first release. The saturated beat
count needs 13 bits, because a direct-mode occasion holds at most 6,912 beats
and the count never passes the failing beat. A beam-mode occasion can hold up
to 27,648 port beats, and its count stops at 8,191. The status codes are given
in the following table. Reports with a status other than OK carry no detection
records. Their header holds the kind, TAG, sequence number, status and
saturated beat count, and every other bit is zero (the weight set, covariance
source and cyclic-shift set included). The count covers the beats of the
occasion that arrived before it was dropped or aborted, and is zero when none
did.

==== ================ ===========================================
Code Name             Meaning
==== ================ ===========================================
0    OK               Processed
1    MISSING_DATA     A later tag arrived before this occasion's packet
2    ROW_LENGTH       Section 2.3
3    ROW_RANGE        Section 2.3
4    ROW_DUP          Section 2.3
5    ROWS_MISSING     Section 2.3
6    OVERRUN          Section 2.3
7    TRUNCATED        Section 2.3
8    TIMEOUT          Section 2.3
9    ABORTED          Section 5.2
==== ================ ===========================================

The detection record fields are given in the following table.

========== ===================================================================
Bits       Field
========== ===================================================================
[3:0]      kind, 2
[6:4]      ghost position, two's complement, -2 to +2, zero for the unrestricted set
[15:8]     preamble index p, r x SHIFTS + v for the unrestricted set
[22:16]    root list entry r
[30:24]    cyclic shift v of the root
[51:32]    timing w in units of 1/N sample
[62:52]    noise bin count n_out
[87:64]    peak power mantissa
[93:88]    peak power exponent
[119:96]   noise sum mantissa
[125:120]  noise sum exponent
========== ===================================================================

All other bits are zero. For a restricted set the preamble index, the
cyclic shift, the timing, the peak power and the ghost position follow section
7.11.

7 Arithmetic
============

7.1 Operators
-------------

Integers are unbounded unless a width is stated. The following operators are
used throughout.

* ``rnd(v, n)`` is ``floor((v + 2^(n-1)) / 2^n)`` for ``n >= 1`` and ``v`` for
  ``n = 0``. It rounds half up.
* ``fl(v, n)`` is ``floor(v / 2^n)``, an arithmetic right shift.
* ``rne(v, n)`` rounds half to even. It is used by the beam accumulation
  alone and is defined in section 2.5.
* ``satw(v)`` limits ``v`` to [-2^(w-1), 2^(w-1)-1], for example ``sat15``.
* ``bl(v)`` for ``v > 0`` is the bit length, ``floor(log2 v) + 1``.
* ``sbl(v)`` is the smallest ``n`` with -2^(n-1) <= v < 2^(n-1).
* Complex values are pairs of integers and each part is treated separately
  unless a product is written.

7.2 Covariance
--------------

Let ``y_a(s, k)`` be the aligned value of stream ``a``, symbol ``s`` and
sequence subcarrier ``k`` (0 to LRA-1, stored at row subcarrier ``kbar + k``).
With ``n`` streams, the accumulated lower triangle is

    A(i, j) = sum over s and k of y_i(s, k) x conj(y_j(s, k)),   i >= j,

taken exactly over every sequence subcarrier of every symbol. The diagonal is
real. With the preamble-free source, ``k`` runs instead over the free
subcarriers of the row, row subcarriers 0 to ``kbar - 1`` and ``kbar + LRA`` to
143 (LRA 139) or 863 (LRA 839), and ``s`` over every symbol of the occasion,
before any combining. ``y`` is again the aligned value of section 2.2, which
for this source is faithful on every subcarrier. The sum has ``F x SYMBOLS``
terms (section 3.2) instead of ``LRA x SYMBOLS``. Let ``D`` be the largest ``A(i, i)``. The covariance exponent is
``s = bl(D) - 14`` when ``D > 0`` and 0 otherwise (``s`` may be negative).
Each part of every entry becomes

    R(i, j) = clamp(rnd(A(i, j), s), -16383, 16383)   for s >= 0,
    R(i, j) = A(i, j) x 2^(-s)                         for s < 0,

so the largest diagonal lies in [8192, 16383]. The loaded matrix is
``R'(i, j) = R(i, j) + LOAD`` on the diagonal and ``R(i, j)`` elsewhere. The
normalization scale drops out of every later result except the covariance
exponent reported in the header.

7.3 Cholesky Factor
-------------------

The factor of ``R'`` is computed column by column, ``k = 0 .. n-1``, with
working values in units of 2^-24 (``W`` below) and accumulations in units of
2^-48, all exact until the rounding stated.

1. Pivot: ``p = R'(k, k) x 2^33 - sum over m < k of |W(k, m)|^2``.
2. If ``p < 2^30`` the attempt fails. The limit lies above the rounding
   residue of an exactly singular matrix and below the smallest pivot of a
   loaded matrix with a condition number of 10^4.
3. Normalization: ``b = bl(p)``, ``q = ceil(b / 2)``,
   ``M = fl(p x 2^24, 2q)``, so that 2^22 <= M < 2^24.
4. Reciprocal square root seed: ``t = fl(M, 18)`` (16 to 63) and
   ``f = M - t x 2^18``. With ``C(t) = rnd_real(2^22 / sqrt(t / 64))`` for
   ``t = 16 .. 64``, where ``rnd_real`` rounds half up,
   ``y0 = C(t) - fl((C(t) - C(t + 1)) x f, 18)``.
5. One Newton-Raphson step:
   ``u = fl(y0 x y0, 22)``, ``v = fl(M x u, 24)``,
   ``y1 = fl(y0 x (3 x 2^22 - v), 23)``.
   ``y1`` approximates 2^22 / sqrt(M / 2^24).
6. Off-diagonal terms for ``i > k``:
   ``g = R'(i, k) x 2^33 - sum over m < k of W(i, m) x conj(W(k, m))``,
   ``h = fl(g x 4, q)`` per part, ``W(i, k) = sat26(rnd(h x y1, 24))`` per part.
7. Handed-over factor: ``L(i, k) = sat16(rnd(W(i, k), 9))`` per part (Q1.15).
   The reciprocal of the diagonal is the pair (``rm``, ``re``) with
   ``re = 24 - q`` and ``rm = rnd(y1, 7)``; if ``rm`` is 65536 it becomes
   32768 and ``re`` is incremented. Its value is ``rm x 2^(re - 15)``.
   The diagonal itself is the pair (``dm``, ``de``) with
   ``dm = min(rnd(M x y1, 31), 32767)`` and ``de = -re`` before the
   increment, value ``dm x 2^(de - 15)``. The identity factor has ``dm = 32767``
   and ``de = 0``. The attempt also fails if ``re``
   exceeds 15 after the increment.

The sums run over ``m`` in increasing order, but they are exact, so the order
has no effect. The first attempt uses ``R'``. If it fails, the retry uses
``R'`` with ``RETRY_LOAD`` added to every diagonal entry and sets the retry
flag. If the retry fails too, the fallback flag is set and the whitener uses
the identity factor (``L = 0`` below the diagonal, ``rm = 32768``, ``re = 0``).
With ``CFG.IRC_BYPASS`` set at push, the covariance is still taken and its
exponent reported, the factorization is not attempted, the identity factor is
used and the bypass flag is set.

7.4 Coherent Combining
----------------------

Group ``g`` holds symbols ``g x NCOH`` to ``g x NCOH + NCOH - 1``. With
``c = ceil(log2(NCOH))`` (0, 1, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4 for NCOH of 1 to
12), the combined value is

    z_a(g, k) = sat15(rnd(sum over the group's symbols of y_a(s, k), c)).

7.5 Whitening
-------------

Forward substitution runs for every group and sequence subcarrier, for rows
``i = 0 .. n-1`` in order. The row scale ``G_i`` is the largest ``re_j`` for
``j <= i``, so it never decreases along the vector. Then

    acc_i = z_i x 2^8 - sum over j < i of fl(L(i, j) x X_j, 15 - G_j)
    X_i   = sat30(rnd(acc_i x rm_i, 15 + G_i - re_i))

The product ``L(i, j) x X_j`` is a full complex product, and ``fl`` applies to
each part. ``X_i`` represents ``X_i x 2^(G_i - 8)`` in the units of the aligned
samples. Any saturation of ``X_i`` sets the whitener saturation flag. The row
scale follows the largest reciprocal so far because a large earlier term
``L(i, j) x_j`` can make ``x_i`` large even where ``l_ii`` is large.

Each output word holds the four subcarriers of one row. Guard subcarriers have
``X = 0``. With ``h = max(0, max over the word's eight parts of sbl(X) - 15)``,
the stored mantissas are ``sat15(rnd(X, h))`` and the word exponent is
``G_i + h``. In fallback or bypass the word exponent is ``E_i + h``, where
``E_i`` is the stream exponent, so that the relative stream scales are kept.
The whitened words replace the row of the group's first symbol. The row
exponent ``F(g, a)`` is the largest word exponent of that whitened row, and the
occasion's largest whitened word exponent ``F_max`` is the largest row
exponent.

7.6 Zadoff-Chu Reference
------------------------

For root ``u`` and length ``L``, let ``v`` be the inverse of ``u`` modulo ``L``.
For ``k = 0 .. L-1``, ``m = (v x k) mod L`` and
``phi = (u x m (m + 1) / 2) mod L``. The reference sample is

    G(k) = (round(32767 cos(2 pi phi / L)), round(32767 sin(2 pi phi / L))),

rounded half away from zero. ``G`` is the DFT of the sequence
``x_u(n) = exp(-j pi u n (n + 1) / L)`` divided by its value at ``k = 0``.

7.7 Correlation and Inverse FFT
-------------------------------

For group ``g``, whitened row ``a`` and root ``u``, the transform input of size
``N`` (256 for LRA 139, 1024 for LRA 839) is

    w(k) = rnd(mant(k), F(g, a) - e(k))      aligned to the row exponent
    Z(k) = sat18(rnd(w(k) x conj(G(k)), 13))  for k < L, 0 otherwise,

where ``mant(k)`` and ``e(k)`` are the whitened mantissa and word exponent of
sequence subcarrier ``k``. The inverse transform is radix-2^2 decimation in
frequency with ``log2 N`` stages (8 or 10), taken in pairs. Stage ``t`` (0
first) works on spans of ``h = N / 2^(t+1)``. Every stage forms, for every pair
``(a, b) = (x[c + i], x[c + i + h])`` with ``c`` a multiple of ``2h`` and
``0 <= i < h``,

    x'[c + i]     = fl(a + b + 1, 1)
    x'[c + i + h] = sat18(fl(a - b + 1, 1))

per part. The stages of a pair differ in what follows the butterflies.

* Even stage ``t``: an output at ``c + i + h`` with ``i >= h / 2`` is
  multiplied by ``+j``, that is ``(re, im)`` becomes ``(-im, re)``. This is
  exact because the imaginary part of a difference is never -2^17.
* Odd stage ``t``: let ``M = 2^(log2 N - t + 1)`` be the block size of the
  pair, so that the stage's blocks are ``M / 2`` long. An output at index
  ``c' + r`` with ``c'`` a multiple of ``M`` and ``r = q + (M / 4) x f``
  (``0 <= q < M / 4``, ``f`` of 0 to 3) is multiplied by the twiddle
  ``T(k x q x 2^(t-1))`` with ``k`` = 0, 2, 1, 3 for ``f`` = 0, 1, 2, 3:

      x'' = sat18(rnd(x' x T(k x q x 2^(t-1)), 16))

  with a full complex product. ``T(0)`` leaves the value unchanged, so
  outputs with ``f = 0`` or ``q = 0``, and every output of the last pair, are
  passed as they are.

The twiddle is ``T(m) = (round(65536 cos(2 pi m / N)), round(65536 sin(2 pi m / N)))``
rounded half away from zero, for ``m`` of 0 to ``3 N / 4``. After the last
stage bin ``n`` of the output is ``x[bitrev(n)]``. The transform is therefore
``X(n) = (1/N) sum Z(k) exp(+j 2 pi k n / N)`` up to rounding, with the block
exponent ``F(g, a)``. Apart from rounding this is the radix-2 transform with
the twiddle ``T(i x 2^t)`` of each stage split into a rotation by ``+j`` and a
remainder moved behind the following stage.

7.8 Power Delay Profile
-----------------------

For each root, the profile sums every transform of every group and whitened row:

    P(n) = sum of rnd(re(X)^2 + im(X)^2, 2 (F_max - F(g, a)))

exactly. The profile is in units of 2^(2 F_max) squared transform units.

The sum cannot overflow 43 bits. Each part of ``X`` lies in [-2^17, 2^17 - 1],
so a term is at most 2 x 2^34 = 2^35, and the shift of ``rnd`` never raises
it. A root sums one transform per group and stream, at most 12 x 16 = 192 for
LRA 139 (12 groups at 16 streams) and at most 2 x NUM_STREAMS = 32 for LRA
839, whose symbols and streams the FIT rule of section 3.2 bounds. The profile is therefore at most 192 x 2^35 = 3 x 2^41,
below 2^43, and needs no saturation.

7.9 Zones, Peaks and Threshold
------------------------------

With ``NCS' = LRA`` when ``NCS = 0``, shift ``v`` (0 to SHIFTS-1) has
``C_v = v x NCS'``. For bin ``n`` let ``w_v(n) = (n x L + C_v x N) mod (L x N)``.
Bin ``n`` belongs to zone ``v`` when ``w_v(n) < NCS' x N``. A preamble with
shift ``C_v`` and delay ``tau`` samples peaks near ``w = tau x N``.

The peak of zone ``v`` is its bin with the largest ``P``; among equal values
the bin with the smallest ``w_v`` wins. Its timing is ``w_v`` of that bin. The
window set holds every bin within ``WINDOW`` bins (circularly) of any zone's
peak, for every zone of the root. The noise sum ``S`` is the sum of ``P`` over
the bins outside the window set, whether or not they belong to a zone, and
``n_out`` is their count. Zone ``v`` of root
``r`` is detected when ``p = r x SHIFTS + v`` is below PREAMBLES and

    P(peak) x n_out x 256 > THRESHOLD x S.

Reported powers use ``mant = fl(x, e)`` and ``e = max(0, bl(x) - 24)``, with
``e = 0`` for ``x = 0``.

7.10 Occasion Noise Floor
-------------------------

Every report with status OK gives a noise figure of the whole occasion in its
header, in both covariance sources. With ``S_r`` and ``n_out_r`` the noise sum
and noise bin count of root list entry ``r`` (section 7.9), the occasion noise
sum is ``NS = sum over r < ROOTS of S_r`` and the occasion noise bin count is
``NB = sum over r < ROOTS of n_out_r``, both exact. For a restricted set the
sums run over the correlated roots of section 7.11.4 only, so an occasion
without a correlated root has ``NS = NB = 0``. The header carries ``NB``
(below 2^16, because ``n_out_r`` is below 1,024 and there are at most 64
roots) and ``NS`` as a mantissa and exponent by the rule of section 7.9
(``NS`` is below 2^59, so the exponent is at most 35).

The floor ``NS / NB`` is the mean power of a profile bin outside the peak
windows, in the unit of the profile of that occasion, 2^(2 F_max) squared
transform units (section 7.8). ``NB`` is zero only when the windows cover every
bin of every root, and ``NS`` is then zero too. Software can compare the two
covariance sources on its own traffic through this floor and through the ratio
of each detected peak power to it.

7.11 Restricted Cyclic-Shift Sets
---------------------------------

A frequency offset of one subcarrier spacing turns the Zadoff-Chu sequence of
root ``u`` into a cyclic shift of itself, so the correlation peak of a user
moves by ``du`` samples, and a fractional offset splits it between the delay
and its neighbours at ``+du`` and ``-du`` (and at ``+2 du`` and ``-2 du``
beyond one spacing). The restricted sets of type A and type B of 3GPP TS
38.211, section 6.3.3.1, place the cyclic shifts of each root so that these
positions of different preambles never meet. With CS_SET 1 or 2 the block
plans the shifts of every root by the formulas of the standard, combines the
profile at every position a preamble can move to, and reports the position
that held most of its energy. Everything in this section applies to LRA 839
and ``N = 1024`` only, and ``L = 839`` below.

7.11.1 Shift Distance
~~~~~~~~~~~~~~~~~~~~~

For root ``u`` let ``q`` be the inverse of ``u`` modulo ``L`` (section 7.6).
The shift distance is ``du = q`` and the sign ``s = +1`` when ``q < L / 2``,
otherwise ``du = L - q`` and ``s = -1``, so ``du`` lies in 1 to 419. An
uplink frequency offset of ``+1`` spacing moves the peak of the user by ``+q``
samples, that is by ``s x du``. Roots 370 (``q = 161``) and 469 (``q = 678``)
have the same ``du`` of 161 and the same shift plan, but opposite signs.

7.11.2 Shift Plan
~~~~~~~~~~~~~~~~~

``a // b`` is the floor of ``a / b``, which is negative for a negative ``a``.
``N_CS`` is the descriptor's NCS (15 to 839). The variables of the standard are
computed from ``du`` by the first case in the following tables whose condition
holds. Every variable that a case does not name is zero, and where no case
holds the root has no shift at all. For type A the cases are given in the
following table.

=========================================== ==================================================================
Condition                                   Variables
=========================================== ==================================================================
A1: ``N_CS <= du`` and ``3 du < L``         | ``n_shift = du // N_CS``, ``d_start = 2 du + n_shift N_CS``
                                            | ``n_group = L // d_start``
                                            | ``nb_shift = max((L - 2 du - n_group d_start) // N_CS, 0)``
A2: ``3 du >= L`` and ``2 du <= L - N_CS``  | ``n_shift = (L - 2 du) // N_CS``, ``d_start = L - 2 du + n_shift N_CS``
                                            | ``n_group = du // d_start``
                                            | ``nb_shift = min(max((du - n_group d_start) // N_CS, 0), n_shift)``
=========================================== ==================================================================

For type B the cases are given in the following table.

=================================================== =========================================================================================
Condition                                           Variables
=================================================== =========================================================================================
B1: ``N_CS <= du`` and ``5 du < L``                 | ``n_shift = du // N_CS``, ``d_start = 4 du + n_shift N_CS``
                                                    | ``n_group = L // d_start``
                                                    | ``nb_shift = max((L - 4 du - n_group d_start) // N_CS, 0)``
B2: ``5 du >= L`` and ``4 du <= L - N_CS``          | ``n_shift = (L - 4 du) // N_CS``, ``d_start = L - 4 du + n_shift N_CS``
                                                    | ``n_group = du // d_start``
                                                    | ``nb_shift = min(max((du - n_group d_start) // N_CS, 0), n_shift)``
B3: ``4 du >= L + N_CS`` and ``7 du < 2 L``         | ``n_shift = (4 du - L) // N_CS``, ``d_start = 4 du - L + n_shift N_CS``
                                                    | ``n_group = du // d_start``
                                                    | ``nb_shift = max((L - 3 du - n_group d_start) // N_CS, 0)``
                                                    | ``nbb_shift = min(du - n_group d_start, 4 du - L - nb_shift N_CS) // N_CS``
                                                    | ``nbbb_shift = ((1 - min(1, nb_shift)) (du - n_group d_start)``
                                                    |     ``+ min(1, nb_shift) (4 du - L - nb_shift N_CS)) // N_CS - nbb_shift``
                                                    | ``db_start = L - 3 du + n_group d_start + nb_shift N_CS``
                                                    | ``dbb_start = L - 2 du + n_group d_start + nbb_shift N_CS``
B4: ``7 du >= 2 L`` and ``3 du <= L - N_CS``        | ``n_shift = (L - 3 du) // N_CS``, ``d_start = L - 3 du + n_shift N_CS``
                                                    | ``n_group = du // d_start``
                                                    | ``nb_shift = max((4 du - L - n_group d_start) // N_CS, 0)``
                                                    | ``nbb_shift = min(du - n_group d_start, L - 3 du - nb_shift N_CS) // N_CS``
                                                    | ``db_start = du + n_group d_start + nb_shift N_CS``
B5: ``3 du >= L + N_CS`` and ``5 du < 2 L``         | ``n_shift = (3 du - L) // N_CS``, ``d_start = 3 du - L + n_shift N_CS``
                                                    | ``n_group = du // d_start``
                                                    | ``nb_shift = max((L - 2 du - n_group d_start) // N_CS, 0)``
B6: ``5 du >= 2 L`` and ``2 du <= L - N_CS``        | ``n_shift = (L - 2 du) // N_CS``, ``d_start = 2 (L - 2 du) + n_shift N_CS``
                                                    | ``n_group = (L - du) // d_start``
                                                    | ``nb_shift = max((3 du - L - n_group d_start) // N_CS, 0)``
=================================================== =========================================================================================

With ``w = n_shift x n_group + nb_shift``, the root has ``Z = w + nbb_shift +
nbbb_shift`` cyclic shifts, and shift ``v`` (0 to ``Z - 1``) starts at

* ``C_v = d_start x (v // n_shift) + (v mod n_shift) x N_CS`` for ``v < w``,
* ``C_v = db_start + (v - w) x N_CS`` for ``w <= v < w + nbb_shift``,
* ``C_v = dbb_start + (v - w - nbb_shift) x N_CS`` for the rest.

For every ``N_CS`` of 15 to 839 and every ``du`` the starts ascend with ``v``,
``C_v + N_CS <= L``, ``Z`` is at most 18 for type A and 11 for type B, and
``n_shift`` is at least 1 in every case that holds.

7.11.3 Zones and Combined Metric
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Zone ``v`` of a correlated root is the set of bins ``n`` with
``w_v(n) < N_CS x N``, where ``w_v(n) = (n x L + C_v x N) mod (L x N)`` as in
section 7.9, with the planned ``C_v``. The term offsets are
``K = {-1, 0, +1}`` for type A and ``K = {-2, -1, 0, +1, +2}`` for type B, and
``T`` is their count, 3 or 5. For ``k`` in ``K`` the ghost offset in bins is

    g_k = round(k x du x N / L),

rounded to the nearest integer for each ``k`` on its own. ``k x du x N / L``
never ends in one half, because ``L`` is odd and ``2 k du N`` is even. The
combined metric of bin ``n`` is

    M(n) = sum over k in K of P((n + g_k) mod N),

exact, with the profile ``P`` of section 7.8. ``M`` is needed on zone bins
only. It is below 5 x 2^43.

The peak of zone ``v`` is its bin ``n*`` with the largest ``M``, and among
equal values the bin with the smallest ``w_v`` wins. The ghost term of the
peak is the ``k*`` in ``K`` with the largest ``P((n* + g_k) mod N)``, and among
equal values the first in the order 0, -1, +1, -2, +2 wins. The timing is

    w = (w_v((n* + g_k*) mod N) - k* x du x N) mod (L x N),

which removes the exact offset of the term, so the timing stays within half a
sample at every offset. The ghost position reported is ``s x k*``, a coarse
estimate of the user's frequency offset in spacings.

The window set of the root holds, for every zone ``v`` of the root and every
``k`` in ``K``, every bin within WINDOW bins (circularly) of
``(n*_v + g_k) mod N``, so that the ghosts of a high-speed user never enter the
noise floor. The noise sum ``S`` and the count ``n_out`` are taken over the
single-bin profile ``P`` outside the window set, as in section 7.9. Zone ``v``
with preamble index ``p`` (section 7.11.4) is detected when ``p`` is below
PREAMBLES and

    M(n*) x n_out x 256 > THRESHOLD x T x S.

The detection record reports ``M(n*)`` as the peak power, ``S`` and
``n_out`` as the noise, the timing ``w``, the cyclic shift ``v`` of the root,
the root list entry ``r`` and the ghost position. A sum of ``T`` bins has a
lighter tail than one bin, so a THRESHOLD chosen for the unrestricted set gives
a far lower false-alarm rate and a lower detection rate in a restricted set.
The host chooses THRESHOLD per set, stream count and symbol count, from the
THRESHOLD table of ``doc/results.rst`` section 5.2.

7.11.4 Root Walk and Report
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The roots of the list are walked in list order. Root ``r`` has ``Z_r`` shifts
and the preamble index of its shift ``v`` is ``p = B_r + v``, with
``B_0 = 0`` and ``B_(r+1) = B_r + Z_r``. The walk ends after root ``ROOTS - 1``
or after the first root with ``B_r + Z_r >= PREAMBLES``, whichever comes
first. A walked root with ``Z_r > 0`` is correlated, so its profile is built,
its zones are searched and its noise sum enters the occasion noise figure of
section 7.10. A walked root with ``Z_r = 0`` is skipped without correlation,
and roots after the end of the walk are neither read nor correlated. Zones with
``p`` at or above PREAMBLES are part of the window set but are never detected.

The header gives the count of preambles searched, ``min(PREAMBLES, B_e)`` with
``B_e`` the sum of ``Z_r`` over the walked roots, and sets the roots-short flag
when ``B_e`` is below PREAMBLES. Both are zero for the unrestricted set. The
buffer half of the occasion is released at the last correlator read of the
last correlated root or at the end of the walk, whichever comes later. Only
the plans of the roots after the last correlated root show that the walk has
ended, so with skipped roots at the end of the list the release waits for
their preparations, ``U_r`` cycles each (section 8).
An occasion without a correlated root is reported with status OK and a header
alone: no detection records, the roots-short flag set, a searched count of
zero, ``NS = NB = 0``, and the covariance, factor and whitening fields as for
any OK report. Its report still leaves in the order of acceptance, and it
never stops the block from taking the next occasion.

8 Processing Time
=================

An occasion that finds every unit free is reported within the sum of its
phase times, counted from its last beat. The terms use ``n`` streams, ``S``
symbols, ``G`` groups of ``NCOH`` symbols, ``R`` roots, sequence length ``L``,
transform size ``N``, ``B`` row beats that hold sequence subcarriers, ``A``
Cholesky attempts (1 or 2), ``P = NUM_STREAMS``, ``D`` detection records and
``V`` covariance vectors (``S x L`` with the sequence source and ``S x F``
with the preamble-free source, with ``F`` free subcarriers per row, 5 for LRA
139 and 25 for LRA 839). The phase times in cycles are given in the following
table, and each test named beside a phase runs in ``make test`` and prints the
cycles it measured. The rows up to the whitening follow the schedules of their
units. The correlation, transform latency and last scan rows hold for the
unrestricted set. An occasion that follows another waits, in each unit, for
the previous occasion to leave it.

================= =========================================================== ==================
Phase             Cycles                                                      Measured by
================= =========================================================== ==================
End of packet     12
Covariance        ceil(V / 2) x max(n + 1, 3) + n (n + 1) / 2 + n + 24        cov_large
Cholesky          A x C(n) + n (n + 1) / 2, C = 32, 66, 147, 332, 1113        chol_large
                  for n = 1, 2, 4, 8, 16
Whitening         (K + 1) x max(W_c, W_l) + P / 2 + 28                        white_large
Correlation       M + (R - 1) x max(M, Scan_u) + 250                          corr_large
Transform latency 129 for N = 256, 469 for N = 1024                           ifft_latency_small
Last scan         Scan_u                                                      det_budget (N = 256)
Report            4 x (D + 1) + 48
================= =========================================================== ==================

The covariance unit takes a pair of vectors every ``max(n + 1, 3)`` cycles,
then finds the largest diagonal entry in ``n`` cycles and hands the
``n (n + 1) / 2`` entries to the Cholesky engine, one per cycle. The Cholesky
phase ends when the whitener has taken the last factor entry. An attempt
takes ``C(n)`` cycles from the last covariance entry to the first factor
entry, and the factor follows at one entry per cycle.

The whitener works on batches of ``P / 2`` row beats, and a batch can hold
beats of two groups, so an occasion has ``K = ceil(G x B / (P / 2))``
batches. A batch takes the longer of its forward substitution,
``W_c = n (n + 1) + P / 2 + 4`` cycles, and its transfer,
``W_l = P / 4 x (max(NCOH + 6, 2 x NCOH) + 2)`` cycles. The combiner keeps
two beats in flight, a beat is ready ``NCOH + 6`` cycles after its first
read, and the write-back of every whitened beat takes the buffer port for one
cycle. The extra batch covers the transfer of the first batch and the forward
substitution of the last, and the last ``P / 2 + 28`` cycles cover the
write-back of the last batch and the start of the correlator. At one stream
the transfer sets the pace (``W_l`` of 36 cycles per 8 beats in the large
build and 9 per 2 beats in the small build). The small build then whitens
faster, because the write-back of its short batches falls into the cycles in
which the combiner waits for a free slot.

The large build has two correlator lanes and the small build one. A root is
fed to the inverse FFT in ``M = G x ceil(n / lanes) x N / 4`` cycles. The
detector holds two profiles and scans one root at a time, and a profile is
written again only once the scan of the root it held has ended, so the roots
follow one another at the pace of the longer of the feed and the scan. In the
unrestricted set a scan takes

    Scan_u = 5 x N / 4 + ceil(WINDOW / 2) + Z + 27

cycles, where ``Z`` is the smaller of SHIFTS and PREAMBLES. The peak pass
reads one bin per cycle, the noise pass reads one word of four bins per cycle
and starts ``ceil(WINDOW / 2)`` words early to cover windows that wrap, and
the threshold pass tests one zone per cycle. On few streams and groups the
scans set the pace (at least 348 cycles per root against a feed of 64 for
LRA 139 on one stream and one symbol), and at 16 streams or 12 groups the
feed does. The generator prepares every root after the first while the previous
root is fed, so only the preparation of the first root counts, and the
constant of the correlation row covers it.

The report row covers a header and ``D`` detection records, for a memory that
takes a write beat within a few cycles and answers a burst within 12 cycles,
as the memory of the top-level testbench does. For the budget case in the
large build (``n = 16``, ``S = G = 12``, ``L = 139``, ``B = 35``, ``R = 4``,
``N = 256``) the sum is about 56,400 cycles. With the preamble-free source
the covariance phase of that occasion takes about 690 cycles instead of
14,350, because only the row beats that hold a free subcarrier are read, so
the same occasion is reported about 13,700 cycles earlier when it finds every
unit free.

In a restricted set the correlation, transform latency and last scan rows are
replaced by the root walk of section 7.11.4.

Each walked root first takes the generator's inverse search, four candidates
per cycle, and the shift plan, so root ``r`` is prepared in

    U_r = ceil(q_r / 4) + 64

cycles, where ``q_r`` is the inverse of the root modulo 839. A root that
follows a correlated root is prepared while that root is fed to the inverse
FFT, which takes longer than any preparation, so its ``U_r`` is hidden. The
preparation of every other walked root counts, whether the root is
correlated or skipped. A correlated root is fed to the inverse FFT in ``M``
cycles, and its profile is complete 469 cycles after its last word. The
detector then scans it in

    Scan_r = N / 4 + Z_r x (T x (ceil(Wz / 4) + 2) + 10) + 60

cycles, where ``Wz = ceil(N_CS x N / L) + 1`` bins bound one zone. The noise
pass reads the profile once, one word of four bins per cycle. Every zone reads
one word per term to start and one per group of four zone bins, then one word
per term at the ghost bins of its peak, and its metric pipeline drains before
the next zone starts.

The correlated roots are numbered in walk order, and times are counted from
the start of the correlator. The walk then follows

    F_r = max(F_(r-1), P_(r-1) - 469) + U'_r + M

    P_r = max(F_r + 469, P_(r-1) + M, E_(r-2) + M)

    E_r = max(P_r, E_(r-1)) + Scan_r

where ``F_r`` is the end of the feed of root ``r``, ``P_r`` the end of its
profile and ``E_r`` the end of its scan. ``U'_r`` is the sum of the
preparations that count from the previous correlated root up to root ``r``,
with ``F_0 = 0`` and the terms of missing roots left out. The
correlation phase ends at ``E_r`` of the last correlated root. Skipped roots at
the end of the walk add their counted preparations after the feed of the last
correlated root, and the phase ends with the later of the two, because the
report waits for the end of the plan. Without a correlated root the phase is
the sum of the counted preparations.

A restricted-set occasion that finds every unit free is reported within the
sum of its phase times. The tests ``top_rs_time_one_<build>`` (one stream, one
symbol) and ``top_rs_time_full_<build>`` (full stream count, two symbols)
check this bound. At full stream count with two symbols the correlation of a
root (2,048 cycles in the small build, 4,096 in the large) is longer than the
scan of any root, so the phase ends with the last root's scan alone. On one
stream and one symbol the correlation of a root is 256 cycles, every scan is
longer, and the scans follow one another from the first profile on.
Restricted sets never apply to LRA 139, so the budget case is unchanged.

In beam mode the phases after the last beat are those of the table with
``n = B``, the beam count, and the end of the packet takes up to 18 more
cycles for the drain of section 2.4. The packet itself takes the accepted
time of section 2.4. For the B4 pair at 64 ports into 16 beams, each occasion
carries 27,648 beats in 768 rows, so the pair is accepted within 119,908
cycles from a source that never lowers TVALID, and each report follows its
own last beat by about the time of the 16-stream budget case. The test
``top_beam_pair_large`` measures both and checks the pair against 120,000
cycles and each report against 106,000 cycles over four slots of 212,500
cycles.

Contexts add no cycles to the phases above. With a single context in use, a
quota of 16 and a ring with room, every figure of this section holds
unchanged. Two figures are measured with several contexts in both builds, each
by the test named.

* Rotation (``top_ctx_rotation_<build>``): four contexts with different
  configurations (direct mode at the full stream count, beam mode from 64
  ports, the preamble-free source, and a reduced stream count) each send
  their B4 pair in turn, one pair per slot of 212,500 cycles, over eight
  slots. Every report is committed within 106,000 cycles of its own last beat.
* Shared slot (``top_ctx_shared_<build>``): two contexts send direct-mode B4
  pairs at the full stream count in the same slot, four occasions back to
  back with the source holding while TREADY is low, every 212,500 cycles over
  four slots. The first pair of the slot is reported within 106,000 cycles of
  its own last beat. The second pair waits for buffer halves, so its latency
  is counted from its line-rate last beat, the cycle in which its last beat
  would have arrived at one beat per cycle directly behind the first pair.
  Every report of a slot is committed before the next slot begins. In the
  large build the third occasion gets a half about 62,500 cycles into the
  slot and the fourth about 87,300 cycles into it, and the fourth is reported
  about 150,500 cycles into the slot, about 123,000 cycles after its
  line-rate last beat, so the 106,000-cycle figure does not hold for the
  second pair. The source must absorb TREADY holds of about 48,700 and 17,900
  cycles. The test prints every latency.

9 Limits of the Preamble-Free Source
====================================

For a high-speed user the frequency offset also moves the preamble itself
into the preamble-free bins, so the premise of that source fails with a
restricted set at large offsets, and the sequence source is the natural choice
there.


The preamble-free source estimates the covariance of interference and noise
alone, so a user whose preamble is strong at every stream no longer whitens
away itself or a weaker user with a similar spatial signature. It has the
following limits, which the covariance source study of ``doc/results.rst``
section 5.1 quantifies for each case.

* It sees only the disturbance present in the 5 or 25 subcarriers at the edges
  of the allocation. A preamble of another root from a neighbour cell on the
  same occasion, and interference on interior resource blocks only, are absent
  from the estimate and pass the whitening, where the sequence source
  suppresses them.
* It over-weights leakage from the resource blocks next to the allocation.
  Own-cell PUSCH next to the allocation puts far more power into the edge bins
  than into the sequence band, so the whitening suppresses directions that the
  sequence band hardly contains.
* A frequency error leaks each preamble into the nearest free bins. At 1.25 kHz
  spacing (LRA 839) an error of 0.16 of the spacing, which 0.1 ppm at 2 GHz
  gives, puts about -13 dB of the preamble into the nearest free bin, so a
  strong user at 16 streams still partly suppresses itself.
* The estimate rests on ``F x SYMBOLS`` vectors, 60 for a B4 occasion of LRA
  139. Pushes with fewer than twice the stream count are refused (section
  3.2), and with few vectors more loading (LOAD) is needed to keep the
  whitening from following the noise of the estimate.

10 Limits of the Restricted Sets
================================

The restricted sets and the combined metric have the following limits, which
the Doppler study of ``doc/results.rst`` section 5.2 quantifies.

* The combining cannot separate two users whose positions coincide after the
  move. The restricted sets keep the ghost positions ``C_v + k du`` of the
  shifts of one root apart from each other's zones for ``|k|`` up to 1 (type
  A) or 2 (type B), and nothing more.
* Beyond the offset a set was made for, about one spacing for type A and two
  for type B, the energy moves to a position outside ``K`` and detection drops.
* A user whose energy sits at ghost term ``k`` also raises ``M`` at
  ``n* + g_k - g_j`` for every other ``j`` in ``K``. For type A the offset
  ``g_k - g_j`` reaches ``2 du``, a position the set does not keep clear, so
  a strong high-speed user can be seen in a second zone of its root.
* Summing ``T`` bins admits ``T`` bins of noise, so a user whose energy stays
  in one term needs more power for the same THRESHOLD ratio than with the
  unrestricted set, and the false-alarm rate at a given THRESHOLD is far lower.
* Symbols are never combined coherently in a restricted set, which costs the
  gain of coherent combining for a slow user.
* About 84% of the roots give no shift at NCS 137 of type B, so a root list
  for the largest zones must be long, and each skipped root costs about 260
  cycles of the correlation phase.

11 Limits of Beam Mode
======================

Beam mode reduces the ports to the beams before the covariance is estimated,
so interference rejection works only inside the space of the chosen beams. It
has the following limits, which the beam study of ``doc/results.rst``
section 5.3 quantifies.

* An interferer whose direction lies outside every chosen beam reaches the
  beams only through their sidelobes. A rank-one interferer stays rank one in
  the beams, so the whitening still rejects it, but an interferer whose
  residue spans more directions than the beams can remove is rejected only by
  the sidelobes, and with the IRC bypass every interferer is.
* A user whose direction lies outside every chosen beam is attenuated in the
  same way and can be lost.
* The choice of beams, their number and their weights are the host's. The
  block applies the weights it is given and checks only that the set is ready
  and that there are at least as many ports as beams.
* The beams are rounded at every accumulation step, so the stored beams
  depend on the arrival order of the port rows (section 2.5), and the
  bit-accurate model follows that order exactly.
* Every port costs one read and one write of the buffer per beat, so beam mode
  accepts one beat per two cycles. An occasion of 64 ports carries four times
  the beats of one of 16 streams and takes about eight times as long to
  arrive.

12 Limits of Contexts
=====================

Contexts share one datapath in time. They have the following limits.

* The occasions of all contexts together must fit the processing time of
  section 8. One B4 pair per slot is reported within 106,000 cycles in any
  mix of modes. Two direct-mode pairs in one slot are sustained with the
  second pair late, as section 8 states. Three pairs in one slot, or a
  beam-mode pair in a shared slot, need more than a slot and are not
  sustained. In every such case TREADY is held, the source must absorb the
  hold, and no report is lost or reordered within a context.
* The block keeps the registers, queue share, rings, weights and reports of
  the contexts apart, but not their time. The latency of a context grows
  while occasions of other contexts are ahead of it in the processing order,
  and the block enforces no time share between contexts.
* Across contexts the order of processing and reports follows the order in
  which the ingress outcomes were decided, which is the order of data
  arrival, and nothing else is promised.
* A context whose ring is full, halted or disabled keeps its queue entries
  until its reports are written, up to its quota, so a quota set above the
  share a cell needs can still take entries from the others while its ring
  is stuck. The sum rule of the quotas keeps the other shares available.
* The context of a packet is taken from TUSER as it arrives. The block cannot
  check that a packet belongs to the cell that its context field names, so
  the source and the interconnect in front of the block must set it.
