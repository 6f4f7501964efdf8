kpd_ldpc specification
======================

``kpd_ldpc`` decodes the DL-SCH transport blocks (TBs) of the PDSCH. It takes
the LLRs of one TB as one packet, undoes the bit interleaving and rate
matching of each code block (CB), adds the soft bits kept in memory from
earlier transmissions of the same HARQ process, writes the combined soft
buffer back, decodes each CB with a layered normalized min-sum decoder,
checks the CB and TB CRCs and sends the TB's bytes and one status beat.
This document gives the behaviour bit for bit, as the RTL and the reference
model implement it, and the interfaces between the units. What is seen at
the ports and registers is in ``ldpc_interface.rst``. The formulas follow
TS 38.212, sections 5.2.2, 5.3.2 and 5.4.2.

.. code-block:: text

    APB4 ─► kpd_ldpc_cfg (registers, job FIFO, counters) ─► irq
                 │ jobs
                 ▼
            kpd_ldpc_job (per-TB and per-CB parameters, one divider, order)
                 │ commands in CB order to rx, harq and out
    LLR stream ─► kpd_ldpc_rx ──► CB buffers A, B ──► kpd_ldpc_core 0 ─┐
    (32 x 8 bit)  (streams,          ▲      │         kpd_ldpc_core 1 ─┤ hard decisions
                  combining)         │      ▼                          ▼
                  m_axi ◄──► kpd_ldpc_harq (stored words in,     kpd_ldpc_out ─► TB bytes,
                                            combined words out)                 status

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Function
   * - ``kpd_ldpc_cfg``
     - APB4 registers, the eight-entry job FIFO (MAX_ITER and AXI_ATTR copied
       in at the push), counters, sticky interrupt status and ``irq``.
   * - ``kpd_ldpc_job``
     - Pops the head job while CTRL.ENABLE is set, checks the descriptor,
       derives the TB and CB parameters with one iterative divider, pairs the
       job with its packet and sends one command per CB to rx, harq and out.
   * - ``kpd_ldpc_rx``
     - Takes the LLR stream, splits it at CB boundaries and into Qm streams,
       accumulates each CB in one of two CB buffers, runs the combining pass
       with harq and hands each ready buffer to the first free core.
   * - ``kpd_ldpc_harq``
     - AXI4 master. Reads the stored words of each CB before its pass and
       writes the combined words after it, with the read-after-write rule
       between jobs.
   * - ``kpd_ldpc_core`` (two)
     - Loads a CB from a buffer, decodes it and keeps its hard decisions in a
       one-CB buffer until out has read them.
   * - ``kpd_ldpc_out``
     - Reads the cores in CB order, checks CRC24B per CB and the TB CRC,
       sends the TB's bytes and posts the status beat.

Job parameters
--------------

The descriptor gives BG, TBS, G, Qm, NL, rv, TBS_LBRM, the HARQ base, the
stored length and the flags (``ldpc_interface.rst``). The job unit derives
the rest once per job, in this order. Every quotient below is taken by the
shared iterative divider, never by a divide operator.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Value
     - Rule
   * - L, B
     - L = 24 if TBS > 3824, else 16. B = TBS + L.
   * - C
     - Kcb = 8448 (BG1) or 3840 (BG2). C = 1 if B ≤ Kcb, else C = ⌈B / (Kcb − 24)⌉.
   * - K'
     - B' = B + 24C if C > 1, else B. K' = B' / C.
   * - Kb
     - 22 for BG1. For BG2 10 if B > 640, 9 if B > 560, 8 if B > 192, else 6.
   * - Zc, iLS
     - The smallest of the 51 lifting sizes a·2^j with Kb·Zc ≥ K'. iLS is the
       index of a in (2, 3, 5, 7, 9, 11, 13, 15).
   * - K, F, N
     - K = 22Zc (BG1) or 10Zc (BG2). F = K − K'. N = 66Zc (BG1) or 50Zc (BG2).
   * - Ncb, Ncb'
     - Ncb = N if TBS_LBRM = 0, else min(N, ⌊3·TBS_LBRM / (2C)⌋). Ncb' = Ncb − F.
   * - E values
     - Q = G / (NL·Qm). E_lo = NL·Qm·⌊Q/C⌋ and E_hi = NL·Qm·⌈Q/C⌉. CB r has
       E_lo when r < C − (Q mod C), else E_hi. E_max is E_hi.
   * - k0, k0'
     - k0 = ⌊m·Ncb / N⌋·Zc with m = 0, 17, 33, 56 (BG1) or 0, 13, 25, 43 (BG2)
       for rv 0 to 3. k0' = k0 − min(F, max(0, k0 − (K' − 2Zc))).
   * - W
     - ⌈Ncb' / 32⌉, the words of a full soft buffer.
   * - old
     - The descriptor's stored length when COMBINE is set, else 0.
   * - Lc
     - The combined length, min(W, max(old, ⌈(k0' + E_max) / 32⌉)). It is the
       same for every CB of the TB.
   * - R
     - The rows decoded. With q = min(32·Lc, Ncb') − 1, p = q if q < K' − 2Zc,
       else q + F, and the last column c = ⌊p / Zc⌋ + 2, R = max(4, c − 21)
       for BG1 and max(4, c − 9) for BG2, at most 46 and 42.
   * - stream starts
     - For each CB and i < Qm: (k0' + i·E/Qm) mod Ncb'.
   * - stride
     - ⌈W / 16⌉ · 512 bytes. CB r's soft buffer starts at base + r·stride.
   * - stored length
     - Reported in the status: Lc when WRITE_BACK is set, else the
       descriptor's stored length.

A descriptor is in error, and the job is neither decoded nor given data
beats, when any of these holds: TBS < 24, TBS > 1,277,992 or TBS not a
multiple of 8; Qm not 2,
4, 6 or 8; NL not 1 to 4; B' not a multiple of C; G not a multiple of NL·Qm,
or Q < C; Ncb < K − 2Zc; E_max > 16·Ncb'; the base address not a multiple of
512; COMBINE set and the stored length above W. The checks follow the
derivation, and the first failing one stops it.

Rate recovery and combining
---------------------------

The soft buffer of a CB is kept in compressed order: the Ncb' positions of
the circular buffer that are not filler, in buffer order. Position p of the
circular buffer (codeword bit p + 2Zc) has compressed index q = p for
p < K' − 2Zc and q = p − F for p ≥ K − 2Zc. The same order is used in the CB
buffers and in the HARQ memory, in words of 32 LLRs (word w holds indices
32w to 32w + 31, index 32w in lane 0).

LLR t of a CB (t = 0 to E − 1, in packet order) belongs to stream
i = t mod Qm at stream offset j = ⌊t / Qm⌋, and lands at compressed index
(start_i + j) mod Ncb'. So every stream writes consecutive indices and wraps
from Ncb' − 1 to 0.

Each CB buffer holds a 12-bit signed accumulator per index. At CB start
every word is marked unwritten, and an unwritten word reads as zero. New
LLRs are added without saturation, and since E ≤ 16·Ncb' no index takes more
than 16 of them, so the sums are exact in any order. LLRs missing from a
short packet add nothing.

The pass then runs over words 0 to Lc − 1 in order. For lane l of word w,
with q = 32w + l, the result is 0 when q ≥ Ncb', else
clamp(acc(q) + s(q), −127, 127), where s(q) is the stored 8-bit LLR when
w < old and 0 otherwise. The result is written back into the CB buffer (the
core loads it) and, when WRITE_BACK is set, to the HARQ memory. Words from
Lc to W − 1 are neither read nor written.

Decoder
-------

Loading
~~~~~~~

A core loads the columns 0 to Kg + R − 1 of the codeword, Kg = 22 (BG1) or
10 (BG2), one column a cycle, into APP values of 10 bits. Lane l of column c
is codeword bit n = c·Zc + l, with position p = n − 2Zc:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Bit
     - APP loaded
   * - n < 2Zc (punctured)
     - 0
   * - K' − 2Zc ≤ p < K − 2Zc (filler)
     - +511
   * - compressed index q ≥ min(Ncb', 32·Lc)
     - 0
   * - otherwise
     - the buffer's 8-bit value at q, sign-extended

Lanes at and above Zc take no part in decoding and are not observed.

Layered normalized min-sum
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row i of the base graph is one layer. Its circulants are the columns j
with a shift V(i, j) in the graph's table for iLS, and s = V(i, j) mod Zc.
For lane l of row i, a_j is the APP of column j at lane (l + s) mod Zc. We
keep per row and lane the normalized magnitudes min1 and min2, the position
of min1, the sign product, and per circulant and lane the sign of its last
variable-to-check value. A row's check-to-variable values are taken as zero
until the row has been written once in the CB.

For every lane l < Zc of row i, in this order:

1. c_old_j = (sign product ⊕ edge sign_j) ? −m : +m, with m = min2 for the
   position of min1 and min1 for every other j, or 0 before the row's first
   write.
2. v_j = sat(a_j − c_old_j), saturated to ±511.
3. mag_j = min(|v_j|, 127). min1 is the smallest mag_j, min2 the
   second smallest (equal to min1 on a tie) and the position of min1 any
   j that has it.
4. Normalization by 0.75: n1 = ⌊3·min1 / 4⌋, n2 = ⌊3·min2 / 4⌋.
5. sign_j = (v_j < 0), and the sign product is the XOR of all sign_j.
6. c_new_j = (sign product ⊕ sign_j) ? −m : +m with m = n2 at the position
   of min1 and n1 elsewhere.
7. APP_j = sat(v_j + c_new_j), saturated to ±511, written back at lane
   (l + s) mod Zc of column j.
8. n1, n2, the position, the sign product and every sign_j are kept for the
   next iteration.

The choice among tied positions does not change any result, because min1
equals min2 then.

An iteration visits the rows in the order of the generated schedule table
and skips every row at or above R. Rows 0 to 3 come first, in that order.
The extension rows may be permuted by the table's generator. The order is
part of the bit-true behaviour, and the reference model reads it from the
table's generator output. The hard decision of an APP value x is 1 when
x < 0, else 0.

Early termination
~~~~~~~~~~~~~~~~~

During an iteration the core keeps two flags over lanes below Zc: changed,
set when a written APP_j has a different hard decision from the a_j that
was read for it, and unsatisfied, set when the XOR of the hard decisions of
the a_j of a row is 1. With ET set, decoding stops after an iteration in
which neither flag was set. Decoding stops in any case after MAX_ITER
iterations. Because the scoreboard lets every read see the latest write,
the flags equal those of a strictly sequential decoder, so the rule needs no
tolerance.

The iteration count reported for a CB is the number of iterations run (1 to
MAX_ITER).

Schedule and pipeline
~~~~~~~~~~~~~~~~~~~~~

A core handles one circulant a cycle in two passes per row. The read pass
reads each circulant's APP column, applies the relative shift and forms
v_j, keeps v_j (and the hard decision of a_j) in the variable-to-check store
and accumulates min1, min2, the position and the signs. The write pass reads
the store back, forms APP_j and writes the column. The write pass of row i
overlaps the read pass of the next row.

APP columns are kept rotated: a column is written in the alignment of the
row that wrote it, and the core remembers that rotation per column. A read
applies the relative shift (V(i, j) − rotation) mod Zc through one cyclic
shifter that serves any Zc. V mod Zc is computed in the read pipeline by a
constant-reciprocal reduction (Zc = a·2^j), with no divide.

The pipeline from a row's last read to its first write is at most 8
cycles. A read of a column whose write is still pending stalls until the
write is done (column scoreboard), or takes the value forwarded from the
write stage. The generated schedule table gives, per row, a read order
(columns shared with the previous row late) and a separate write order
(columns shared with the next row early). Its generator runs a cycle model
of the pipeline and reports the circulant and stall cycles per iteration,
which the decoder budget run checks against the RTL's count.

In the RTL the read pass takes a sequencer stage, the table look-up and the
reciprocal multiply before the circulant issues, three cycles after the
sequencer. After issue come the forwarding select and the relative shift,
two shifter stages, v = sat(a − c_old) with the store writes and |v|, and
the min accumulation. The write pass reads the store, forms APP_j and writes
the column in three stages. A row's last read and its first write are
exactly 8 cycles apart. Each column keeps a 2-bit count of writes
outstanding (loads and read-pass reads add one, writes take one away). A
read of a column with a pending write issues only when that write happens
in the same or the next cycle, and then takes the data and rotation
forwarded from the write stage or the stage before it. Two row slots hold
the per-row state, and a row may take a slot whose previous row has at most
6 write-pass entries left.

Loading overlaps decoding, because the scoreboard holds a read of a column
that has not been loaded yet. Columns 0 and 1 are punctured and need no
load request, and ``ld_done`` follows the last request by three cycles.
With ET set the pipeline drains at the end of every iteration before the
flags are judged. A CB with MAX_ITER 0 runs one iteration.

The generator (``rtl/ldpc/tables/gen_ldpc_tables.py``) orders the extension
rows greedily in two groups (rows 4 to 23 and 24 to 45 of BG1, 4 to 19 and
20 to 41 of BG2), so that a first transmission decodes an optimized prefix,
and tunes the read and write orders for R = 24 (BG1) and R = 20 (BG2). The
row order is in ``rtl/ldpc/tables/ldpc_row_order.txt`` and the cycle
model's figures for every R in ``ldpc_schedule_report.txt``.

Hard decisions
~~~~~~~~~~~~~~

After the last iteration the core writes the hard decisions of the K' bits
c_0 to c_{K'−1} (columns 0 upwards, unrotated) into its one-CB hard-decision
buffer. It does so by one more pass of the systematic columns through the
read pipeline with a zero shift. The core may then take its next CB and
decode it, but that pass waits until out has released the buffer, and
``cb_ready`` is high only while the core is idle and drained.

CRCs and output
---------------

The CRC polynomials are CRC24A, CRC24B and CRC16 of TS 38.212, section
5.1, with zero initial value and no final inversion. A check passes when the
remainder over the data bits followed by the CRC bits is zero.

With C > 1, each CB's K' bits are checked with CRC24B, and the first K' − 24
bits of CBs 0 to C − 1, concatenated, are the B bits of the TB. With C = 1
the CB's K' = B bits are the TB. The TB CRC (CRC24A when TBS > 3824, else
CRC16) is checked over the B bits. The first TBS bits a_0 to a_{TBS−1} are
sent as TBS/8 bytes, byte k made of a_{8k} (bit 7) to a_{8k+7} (bit 0). The
bytes are sent whether the CRCs pass or not.

HARQ memory
-----------

The memory holds 8-bit LLRs, 32 to a 256-bit word, word w of CB r at byte
address base + r·stride + 32w. A CB's reads cover words 0 to old − 1 and its
writes words 0 to Lc − 1 (none when WRITE_BACK is clear). Bursts are INCR,
full width, and cover the words 16b to 16b + 15 that lie below the length,
so a burst never crosses a 512-byte boundary, and so never a 4 KB one.

harq issues a read burst only when its beats have room in the 128-beat read
buffer, with at most eight outstanding, so RREADY is always high. A burst
with an error response on any beat is delivered as zeros, and the job's read
error flag is set. Write data follows its AW. Write responses are in order
(one ID). An error response sets the job's write error flag and counts as an
answer.

harq keeps up to four jobs live, each with its count of unanswered write
words and open read bursts. A read burst leaves the read buffer only once
its last beat is in, so that a burst with an error response can be turned
into zeros. An AW is issued once the burst's first word is in the write
FIFO, at most eight writes are outstanding, and RLAST, RID and BID are not
used (bursts end on the block's own beat count).

Read after write. A job whose COMBINE is set issues its first read only
after every write of every earlier job has been issued and answered. harq
counts this per job: each job's expected words (C·Lc when WRITE_BACK is set,
else 0) become known with the job's first command, and a read of job n may
be issued only when the answered words of every earlier job equal their
expected words. A count of writes outstanding now would be wrong, because an
earlier job's writes may not have been issued yet when the next job's
commands arrive.

The read-after-write rule and the CB pipeline were model-checked before
their RTL was final (``ldpc_model_check.rst``, ``make model``). That work
fixed these rules:

- The rule compares every earlier job's answered words with its expected
  words, not only the job just before, which may have nothing to write. It
  waits for write responses, not for the writes' issue, and counts earlier
  jobs only, so a job with COMBINE and WRITE_BACK never waits for itself.
- harq's write side keeps issuing writes and taking responses while its
  read side waits, and every decoded job reaches harq's per-job counting,
  also with neither COMBINE nor WRITE_BACK (expected words 0).
- The memory system must make a write visible to every read issued after its
  response, and must perform writes of one ID in order, also for bufferable
  AxCACHE values.
- A freed CB buffer, hard-decision buffer or status slot is seen free one
  cycle later. A core holding a finished CB is not free, fills end oldest
  first and passes run one at a time in CB order, so every core and
  hard-decision buffer holds CBs older than any still in a CB buffer.
- At most six CBs (two buffers, two cores, two hard-decision buffers) lie
  between the input and out, so the 4-bit sequence number never names two
  live CBs.

Packets and jobs
----------------

Packets pair with jobs by tag. The job unit pops the head job and derives
it. It then waits until rx has no packet bound and no command waiting, and
looks at the beat at the front of the input (``pkt_valid``, ``pkt_tag``):

- The tag is the job's: the job is sent to rx (one command per CB, or one
  drop command when the descriptor is in error) and rx binds the packet.
- The tag is that of a later job, still in the job FIFO or already popped
  and being derived: the job closes as packet missing. It is sent to out
  alone, and the next job is taken.
- Otherwise the job waits with the beat unread, until the packet's own job
  is pushed or another beat is at the front.

A bound packet ends at TLAST or at a beat whose tag differs from the bound
tag; that beat stays at the front and starts the next packet. rx takes E_r
LLRs for CB r from the packet. If the packet ends early, the CB and the CBs
after it are completed with erasures and decoded, and the job's short flag
is set. If the G-th LLR's beat has no TLAST, the following beats are dropped
through TLAST or up to the next tag change, and the long flag is set. The
lanes after the G-th LLR of a beat are ignored. A drop command consumes the
packet through its end and sets no flag.

rx takes a beat only in the cycle its last used lanes are consumed, so
TREADY is combinational and a beat that also starts the next CB waits until
that CB has a buffer. Updates of one word from several streams in one cycle
are merged when their lanes do not overlap and applied one after another
otherwise, which gives the same sums.

Ordering and ownership
----------------------

Jobs, CBs and statuses keep push order. Every command of job n reaches its
unit before any command of job n + 1. The job unit sends each destination
its own commands in CB order and does not wait for one destination to take
a command before offering the next to another, so a full command queue at
out never holds back rx.

A CB buffer is owned by one stage at a time: fill, then pass, then load by
one core, then free. The fill of a CB waits for a free buffer, with TREADY
low. CBs go to cores in CB order, each to the first free core (core 0 when
both are free). out reads the cores strictly in CB order, using the
sequence number that the job unit stamps on each CB (4 bits, counting every
decoded CB), so a core that finishes early keeps its result in its
hard-decision buffer. The oldest CB never waits on a resource that a
younger CB holds. Backpressure on either output stream stops out, then the
cores, then rx, then the input, and never drops data.

The two output streams are ordered each on its own, so data beats of a
later job may leave before an earlier job's status, for example while that
status waits for its write responses.

The status of a decoded job is posted after its last data beat, after rx
has ended its packet and after harq has every write response of the job.
The status of a job with a descriptor error is posted after rx has dropped
its packet. The status of a missing job is posted when out reaches it.

Internal interfaces
-------------------

All streams below use valid and ready, with a transfer in a cycle where
both are high, and keep their payload stable while valid is high and ready
low. Packed fields are defined in ``rtl/ldpc/kpd_ldpc_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Signals
     - From, to
     - Meaning
   * - ``job_valid``, ``job_ready``, ``job_desc``
     - cfg, job
     - Head of the job FIFO. Valid only while CTRL.ENABLE is set. A
       transfer pops the job.
   * - ``queue_valid``, ``queue_tags``
     - cfg, job
     - Valid bit and tag of each FIFO entry, entry 0 at the head.
   * - ``pkt_valid``, ``pkt_tag``
     - rx, job
     - High when rx has no packet bound, its command queue is empty and a
       beat is at the front of the input. The tag is that beat's. A command
       taken by rx clears it from the next cycle.
   * - ``rxc_*``
     - job, rx
     - One command per CB of a decoded job (kind CB), or one drop command.
       A CB command carries the tag, first and last flags, E, Qm, E/Qm, the
       Qm stream starts (15 bits each, stream i at bit 52 + 15i), the old
       length, WRITE_BACK and the CB parameters for the core.
   * - ``hqc_*``
     - job, harq
     - One command per CB of a decoded job: CB base address, read length
       (old), write length (Lc or 0), first and last flags, the job's
       expected words (valid with first), AxCACHE and AxPROT.
   * - ``outc_*``
     - job, out
     - One command per CB of a decoded job (kind CB), or one command for a
       job with a descriptor error (kind DROP) or a missing packet (kind
       MISSING). It carries the tag, first and last flags, the sequence
       number, K', C, TBS, the TB CRC type and the stored length for the
       status.
   * - ``hq_rd_*``
     - harq, rx
     - Stored words, exactly old words per CB, in CB and word order.
   * - ``hq_wr_*``
     - rx, harq
     - Combined words, exactly Lc words per CB when WRITE_BACK is set, none
       otherwise.
   * - ``rx_done_*``
     - rx, out
     - One report per job bound in rx (decoded or dropped), when the packet
       has ended and the last CB's fill is over, with the short and long
       flags.
   * - ``hq_done_*``
     - harq, out
     - One report per decoded job, when every read of the job has returned
       and every write has been answered, with the read and write error
       flags.
   * - ``cb_valid[k]``, ``cb_ready[k]``, ``cb_params``
     - rx, core k
     - Hand-off of a ready buffer and its CB parameters. ``cb_ready`` is high
       while the core can take a CB. rx raises ``cb_valid`` for one core at a
       time.
   * - ``ld_en``, ``ld_word``, ``ld_data``
     - core k, rx
     - Column load from the buffer handed to core k. A request for word w
       returns words w to w + 15 on ``ld_data`` exactly two cycles later,
       word w + k at bits 256k upwards and LLR l of a word at bits 8l
       upwards. Words at or past W are undefined.
   * - ``ld_done``
     - core k, rx
     - One-cycle pulse after the last load. The buffer is free from then on.
   * - ``hd_valid``, ``hd_seq``, ``hd_iters``
     - core k, out
     - The hard-decision buffer holds the CB with this sequence number,
       decoded in this many iterations. Stable until ``hd_release``.
   * - ``hd_rd_en``, ``hd_rd_addr``, ``hd_rd_data``
     - out, core k
     - Reads 128 hard decisions, c_{128a} to c_{128a+127} at bits 0 upwards,
       one cycle after the request. Bits at and past K' are undefined.
   * - ``hd_release``
     - out, core k
     - One-cycle pulse after out's last read of the CB.

Budgets
-------

The budgets of the plan stand, each measured by its make target at
450 MHz. The decoder, BG1 with Zc = 384, K' = 8448, E = 16,896 (rows 0 to
23, 210 circulants an iteration), 8 iterations and ET off, finishes within
2,400 cycles from the core's first column load to its last hard decision.
The new-data load slot (four TBs of TBS 53,288, C = 7, Zc = 352) posts all
four statuses within 33,750 cycles and the same slot as an rv 2
retransmission within 56,250 cycles. A one-CB TB (BG1, Zc = 384,
E = 16,896) posts its status within 3,600 cycles of its last LLR for rv 0,
and within 4,400 cycles for an rv 2 retransmission at full length. The
input takes at least 0.95 beats a cycle over a CB with 8,192 ≤ E ≤ Ncb'
while a CB buffer is free, for Qm 2, 4, 6 and 8, and at least 0.5 with
repetition.

Reset
-----

``rst_n`` resets the whole block: every job, command, buffer, count,
register and flag. The RAMs are not cleared, and nothing reads them before
writing (the written bits of the CB buffers and the per-row valid bits of
the cores are reset). While ``rst_n`` is low no port accepts a transfer and
no valid is driven. The memory system, the LLR source and the output sinks
must be reset together with the block, because AXI4 resets a master only
with its slaves.
