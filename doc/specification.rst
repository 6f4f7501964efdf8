Kenton-PDCCH specification
==========================

This is the behaviour that the RTL and the reference model both implement.
Ports, registers and the configuration RAM layout are in ``interface.rst``.
The reference document is *Understanding the Heart of the 5G Air Interface:
An Overview of Physical Downlink Control Channel for 5G New Radio*, cited
here as the overview. Where it is silent we follow TS 38.211, TS 38.212 and
TS 38.213 and name the section.

Design
------

Work for one slot of one cell flows through the units in this order::

   slot tick --> kpd_cfg --> kpd_plan --+--> windows --> kpd_llrbuf <-- LLR stream
                   ^                    |                    |
   APB ------------+                    +--> decode lists    | REG rows
                                        |    and snapshots   v
                                        +--> kpd_sched --> kpd_gather --> kpd_rr
                                                 ^                          |
                                                 | verdicts                 v
                                   result <-- kpd_crc <-- paths <-- kpd_scl (dispatcher, decoders)

At a tick, ``kpd_cfg`` copies a committed shadow configuration into the
active bank and hands the tick to the planner. A cell's copy starts only
after the planner has finished both passes of every earlier request of that
cell, and the planner reads a cell only after its copy has ended, so a slot
is always planned from one configuration. The tick is handed over as soon
as no copy of its cells waits for an earlier request, so the planner can
work on one cell while the next one is still copied. ``kpd_plan`` reads the ticked
BWP, decides which monitoring occasions the slot has, groups them into
windows of up to three symbols and publishes each window to ``kpd_llrbuf``.
It then maps the candidates, writes one descriptor per decode into the
window's context and commits the context. ``kpd_llrbuf`` stores the LLRs of
each window in one of four buffers. ``kpd_sched`` issues a context's
descriptors once the symbols they need have arrived. ``kpd_gather`` reads the
candidate's REGs in PDCCH order and descrambles them, ``kpd_rr`` undoes rate
matching and computes the frozen set, a list-8 decoder produces eight paths,
and ``kpd_crc`` checks CRC and RNTI and posts the DCI.

We keep a snapshot of the configuration with every context, so a later
commit or BWP switch never changes an occasion that is already planned.

Contexts, snapshots and windows
-------------------------------

Each cell has eight contexts, so that the four windows of one slot and the
four of the next can be live together. A context holds one window: its slot,
first and last symbol, a 64-entry descriptor list and a 64-word snapshot. It
is taken by the planner in pass 1 (the lowest-indexed one that was free
when the plan request was taken) and freed by
the scheduler when its window is closed, its plan is committed and it has
received one verdict per decode. A committed context with no decodes is
cancelled instead, which also frees any LLR buffer already bound to it. The scheduler releases
a cancelled context at once, and ``kpd_llrbuf`` sends no further progress for
it.

The descriptor RAM holds 32 contexts of 64 entries (address
``cell x 512 + ctx x 64 + entry``). C-RNTI-class decodes fill a context from
entry 0 upward and special-purpose decodes from entry 63 downward, so the
two lists share the 64 entries. The scheduler issues the C list first.

The snapshot RAM holds 32 contexts of 64 words (address ``cell x 512 +
ctx x 64 + word``). The planner writes it while it publishes the window. The
scheduler and ``kpd_crc`` each keep their own copy, written together.

.. list-table:: Snapshot words
   :header-rows: 1
   :widths: 14 86

   * - Word
     - Content
   * - 0
     - [9:0] frame, [16:10] slot, [18:17] BWP, [21:19] mu.
   * - 1
     - [15:0] scrambling C-RNTI (the lowest-indexed valid RNTI of type 0, or 0).
   * - 2
     - [3:0] window first symbol, [7:4] window last symbol.
   * - 4 + s
     - DCI size ``s``, as in the configuration RAM. Entry 3 reads 0 when the size budget dropped it.
   * - 8 + n
     - Local set ``n``: [7:0] RNTI-type mask, [8] CSS.
   * - 20 + 4k
     - CORESET ``k``: group bitmap bits 31:0.
   * - 21 + 4k
     - [12:0] bitmap bits 44:32, [24:16] RB offset, [27:26] duration, [28] interleaved.
   * - 22 + 4k
     - [8:0] shift index mod the bundle count, [17:9] bundle count ``N_REG / B``, [26:18] interleaver columns ``C``, [28:27] bundle size code, [30:29] interleaver size code.
   * - 23 + 4k
     - [15:0] scrambling ID ``n_ID`` (the DMRS scrambling ID if valid, else the cell ID), [23:16] ``N_CCE``.
   * - 32 + r
     - RNTI ``r``, as in the configuration RAM.

Other words are written as zero, and so are the four words of an unusable
CORESET. A non-interleaved CORESET is written with bundle size code 2,
interleaver size code 0, shift 0, columns 0 and ``N_CCE`` bundles.

.. list-table:: Decode descriptor (64 bits)
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - 1:0
     - CORESET, local index in the BWP.
   * - 5:2
     - First symbol of the occasion, 0 to 13.
   * - 9:6
     - Last symbol of the occasion.
   * - 17:10
     - First CCE.
   * - 20:18
     - AL code, ``L = 2^code``.
   * - 28:21
     - ``K = max(A, 12) + 24``.
   * - 32:29
     - Size mask (sizes merged into this decode).
   * - 33
     - Scrambled with the C-RNTI.
   * - 34
     - Class, 0 C-RNTI, 1 special.
   * - 42:35
     - RNTI-type mask.
   * - 52:43
     - Set mask, by local set index.
   * - 63:53
     - Zero.

Planning
--------

The planner takes plan requests from ``kpd_cfg``. A request names the cells
that ticked in one cycle, each with frame, slot and BWP. Requests are served
in arrival order, but pass 1 of every waiting request runs before pass 2 of
any cell, so the windows of all cells are published early. Within a request,
cells are taken in index order, and pass 1 waits at a cell whose COMMIT copy
has not yet ended. A cell keeps the pass-1 results of two
requests (one waiting for or in pass 2, one newer), so only a third request
of a cell waits until the oldest one's pass 2 has ended. A cell joins the
pass-2 queue when its pass 1 ends, or, if its older results are still
waiting, when their pass 2 ends.

Pass 1 reads the BWP word, the cell word, the size and RNTI tables, the
BWP's three CORESETs and ten sets. A BWP whose valid bit is clear plans
nothing. A mu above 3 takes the limit registers of mu = 3. With mu from the BWP word the slot count is ``n_abs = frame x 10 x
2^mu + slot``. Set ``s`` is monitored in this slot when it is enabled, its
CORESET is valid and usable, and ``(n_abs - offset) mod periodicity <
duration``, with the subtraction taken modulo ``10240 x 2^mu``. A set with
periodicity 0 is never monitored. A set that passes this test but whose
CORESET is unusable raises CFG_GEOMETRY once.

Every set bit ``n`` of the symbol bitmap of a monitored set is an occasion
spanning symbols ``n`` to ``n + d - 1``, where ``d`` is the CORESET duration.
An occasion past symbol 13 raises CFG_GEOMETRY once and is dropped. Occasions are
visited in priority order: CSS sets by ascending index, then USS sets by
ascending index, and each set's occasions by ascending first symbol.

The QCL-TypeD rule keeps a record of 14 symbols. An occasion whose CORESET
has a valid QCL-TypeD id is dropped if any of its symbols is already marked
with a different id. A kept occasion marks its unmarked symbols with its
CORESET's id, if valid. A drop by this rule raises no cause. Cells of one band group that are in the same request
share one record, and their sets are visited as CSS of every such cell in
cell-index order, then USS of every such cell (TS 38.213 section 10.1).

The kept occasions of a cell are grouped into windows. The first window
starts at the lowest first symbol of any kept occasion and spans three
symbols. Every kept occasion that starts inside it belongs to it. If such an
occasion ends after the window it raises OCCASION_CROSSING and is dropped.
The next window starts at the lowest first symbol not yet covered, and so
on. A window's last symbol is the highest last symbol of its occasions. A
fifth window, or one that finds no free context, is dropped with its
occasions and raises OCCASION_OVERFLOW once. A window without a free
context still counts toward the four. A window whose occasions all cross
takes no context and does not count. Each window takes a context, writes
the context's snapshot, and is published to ``kpd_llrbuf``. ``pass1_busy``
of a cell is high from the request's acceptance to its last publish.

Pass 2 maps the sets of a cell in the same priority order, with only the
kept occasions. For each occasion of a set (ascending symbol), each AL ``L``
in 1, 2, 4, 8, 16 with ``M > 0`` candidates and ``L <= N_CCE``, each
candidate ``m`` from 0 to ``M - 1``, and each size ``s`` of the set's size
mask in ascending order, the planner forms a decode:

* The first CCE is ``L x ((Y + floor(m x N_CCE / (L x M))) mod floor(N_CCE /
  L))``. ``Y = 0`` for CSS. For USS ``Y = A^(slot + 1) x Y(-1) mod D`` with the
  CORESET's multiplier, modulus and seed, computed once per CORESET and tick.
  ``slot`` is the slot number in the frame. A modulus of 0 gives ``Y = 0``.
* The RNTI-type mask is the set's mask AND the size's mask. If it is zero,
  the size is skipped for this set.
* ``K = max(A, 12) + 24``. If ``K > 108 L`` the size is skipped for this
  candidate and K_GT_E is raised.
* The scrambling bit is set for a USS set whose CORESET has a valid DMRS
  scrambling ID.

A decode whose key (CORESET, first symbol, first CCE, AL, K, scrambling bit)
is already in the slot's list is merged: its RNTI-type, set and size masks
are ORed into the existing descriptor, and it is neither counted nor queued
again. The class of a merged decode stays that of the decode that created
it.

Every new decode counts one blind decode. Every CCE of a new candidate that
is not yet marked in the occupancy map of its (window, CORESET, first
symbol) counts one CCE. The cell's limits are ``M = min(M_MAX[mu],
M_total)`` and ``C = min(C_MAX[mu], C_total)``. With ``S`` the sum of
``N_CELLS[0..3]``, ``M_total = floor(N_CAP x M_MAX[mu] x N_CELLS[mu] / S)``
when ``S > N_CAP``, and there is no total limit otherwise. ``C_total`` is
formed the same way. When a set would take either count over its limit, the
set is rolled back and dropped together with every later set of the cell.
The limits are checked after every new decode, so the set is abandoned at
the first decode over either limit. K_GT_E events raised before that point
stand. The overflowing set and every later set with kept occasions each
raise their drop cause once.
On the primary cell a dropped CSS set raises CSS_OVER_LIMIT and a dropped
USS set raises OVERBOOK_PCELL. On a secondary cell every drop raises
OVERBOOK_SCELL (and CSS_OVER_LIMIT for CSS).

Size entries with ``A = 0`` are unused. If all four entries are valid and of
the C-RNTI class, SIZE_BUDGET is raised (for a valid BWP) and entry 3 is not
monitored.

A CORESET is unusable, and raises CFG_GEOMETRY when a set needs it, if its
valid bit is clear, its bitmap is empty, its duration is 0, its last RB
``offset + 6 x (highest group) + 5`` is past 274, or it is interleaved with a
bundle size not allowed for its duration (2 or 6 for durations 1 and 2, 3 or
6 for duration 3), an interleaver size code of 3, or ``N_REG / (B R)`` not an
integer. A non-interleaved CORESET uses ``B = 6``.

When pass 2 of a window's cell ends, each of its contexts is committed with
its C and special counts. A context with no decodes is committed with zero
counts, which cancels it.

All divisions and modulo operations use one iterative radix-4 divider.

LLR buffers
-----------

There are four LLR buffers of 1,024 rows. A row is one REG (18 LLRs of 6
bits) at row ``(symbol - window first symbol) x 275 + PRB``. Every row has a
written bit, cleared when the buffer is bound to a window and set when the
row is written. A row that was not written in this window reads as 18 zero
LLRs.

Each cell keeps its published windows in publish order, in one entry per
context. Only the head window, the oldest of the cell, is open. A window
leaves its entry when it closes or when its context is cancelled, whether it
is the head or not, so a cancelled window never holds up a later window, a
publish or the input. A context is released only after its window has left,
so every publish is accepted in its own cycle. A beat goes to the head
window when the slot matches and the symbol lies in the window. A buffer is
bound to the head window at its first beat. The window closes at the ``tlast`` of its last symbol, or early (with
INPUT_SHORT) at a beat for a later symbol, a later window or a newer slot.
``kpd_llrbuf`` reports to the scheduler the buffer bound, the highest symbol
whose ``tlast`` has been seen, and the closing. A buffer is freed when its
window is closed and the gather has finished the context's last read, or
when the context is cancelled.

A cancel reaches the beats from the cycle after its pulse. A beat handled in
the cycle of the pulse still sees the window. It can bind a buffer, write
rows or close the window (early, with INPUT_SHORT, if it belongs to a later
window), and the cancel frees that buffer and discards the rows and the
progress one cycle later. Every beat spends at least one cycle in the input
queue, so a beat taken at the LLR port in or after the cycle of the cancel
always finds the window cancelled. Two cancels of one cell arrive in
different cycles, because the scheduler takes one commit a cycle, and each
takes its own window out.

A beat that no published window of its cell covers is held while the
cell's tick is pending or in pass 1, and otherwise dropped (INPUT_UNPLANNED).
Beats for a cancelled window or an older slot are dropped silently. A cell
remembers the cancelled windows of the last two slots in which one of its
windows was cancelled, so a beat for a window cancelled in an earlier slot
is silent only if its slot is older. During
a hold such a beat is held like any other, because slot numbers repeat every
frame, and it is dropped silently only if no published window covers it once
the hold ends. Slot numbers cannot be ordered across a frame wrap without
mu, so a beat counts as a newer slot only when a later published window of
its cell covers it. LLRs are stored with -32 taken as -31, LLR ``i`` of a
row at bits ``6i+5:6i``.

Scheduling
----------

The scheduler keeps committed contexts in commit order. A context's next
descriptor is ready when its last symbol's ``tlast`` has been seen or the
window is closed. The scheduler issues the ready descriptor of the oldest
context that has one, C list first, and stamps it with an 8-bit sequence
number that counts issued decodes. Gather reads only rows of symbols that
have been completed, while later symbols of the same window are written.
Writes have priority at a buffer's RAM port.

CCE-to-REG mapping and PDCCH order
----------------------------------

A CORESET has ``N_RB = 6 x popcount(bitmap)`` RBs and ``d`` symbols, so
``N_REG = N_RB x d`` and ``N_CCE = N_REG / 6``. REGs are numbered time first
(overview, section II-B), so REG bundle ``i`` covers CORESET RBs ``i w`` to
``i w + w - 1`` in every symbol of the CORESET, with ``w = B / d``. CORESET RB
``r`` is PRB ``offset + 6 g + (r mod 6)``, where ``g`` is the index of the
``(r / 6)``-th set bit of the bitmap.

CCE ``j`` consists of bundles ``f(6j/B + k)`` for ``k = 0 .. 6/B - 1``. For
non-interleaved mapping ``f(x) = x``. For interleaved mapping
``x = c R + r`` with ``r < R`` and ``f(x) = (r C + c + n_shift) mod (N_REG / B)``,
with ``C = N_REG / (B R)`` (TS 38.211 section 7.3.2.2).

The candidate's LLRs are taken frequency first (TS 38.211 section 7.3.2.5):
for each symbol of the CORESET in ascending order, for each of the
candidate's REGs in that symbol in ascending PRB order, the 18 LLRs of the
REG in order. This gives ``E = 108 L`` LLRs ``e_0 .. e_(E-1)``.

Descrambling follows TS 38.211 section 7.3.2.3 with
``c_init = (n_RNTI x 2^16 + n_ID) mod 2^31``. ``n_RNTI`` is the snapshot's
scrambling C-RNTI when the descriptor's scrambling bit is set, else 0.
``e_i`` is negated when ``c(i) = 1``. Because inputs are limited to -31 to 31
the negation never overflows. The 1,600-step warm-up is a constant GF(2)
matrix applied to ``c_init``, and the generator then steps 16 bits a cycle.

Rate recovery
-------------

The code length follows TS 38.212 section 5.3.1 with ``n_max = 9``:
``n1 = ceil(log2 E) - 1`` if ``E <= (9/8) 2^(ceil(log2 E) - 1)`` and
``K / E < 9/16``, else ``ceil(log2 E)``. ``n2 = ceil(log2 (8 K))``,
``n = max(min(n1, n2, 9), 5)`` and ``N = 2^n``.

The sub-block interleaver of TS 38.212 section 5.4.1.1 gives
``J(n) = P(floor(32 n / N)) x N / 32 + (n mod N/32)`` with the 32-entry
pattern ``P``. We form ``y_n``, the LLR of rate-matched position ``n``:

* ``E >= N`` (repetition): ``y_n`` is the sum of every ``e_k`` with
  ``k mod N = n``, saturated to -127 to 127.
* ``E < N`` and ``16 K <= 7 E`` (puncturing): ``y_n = 0`` for
  ``n < N - E``, else ``y_n = e_(n - N + E)``.
* Otherwise (shortening): ``y_n = e_n`` for ``n < E``, else ``y_n = 127``.

The decoder's channel LLR at codeword position ``J(n)`` is ``y_n``, eight
bits wide.

The frozen set follows TS 38.212 section 5.3.1.2. Let ``F`` be empty when
``E >= N``. With puncturing, ``F`` holds ``J(n)`` for ``n < N - E`` and the
first ``T`` positions, ``T = ceil(3N/4 - E/2)`` if ``E >= 3N/4`` else
``ceil(9N/16 - E/4)``. With shortening, ``F`` holds ``J(n)`` for ``n >= E``.
The information set is the ``K`` most reliable positions of the reliability
sequence below ``N`` that are not in ``F``. All other positions are frozen.
DCI has no parity-check bits.

Decoder
-------

The decoder is a fast simplified successive-cancellation list decoder
(Fast-SSCL) with list size 8. The CRC selects among its eight paths later,
in ``kpd_crc``. It decodes ``u_0`` to ``u_(N-1)`` in order on the tree of
``G_N = F^(x n)``, ``F = [[1, 0], [1, 1]]``, but stops the descent at the
special nodes below and decides a whole node at once. A node with LLRs
``a_0 .. a_(2m-1)`` gives its left child ``f(a_i, a_(i+m))`` and its right
child ``g(a_i, a_(i+m), b_i)``, where ``b`` are the left child's partial
sums. The node's partial sums are ``b_i XOR b'_i`` and ``b'_i``, with ``b'``
from the right child.

* ``f(a, b) = s(a) s(b) min(|a|, |b|)`` with ``s(x) = -1`` for ``x < 0`` and
  ``+1`` otherwise.
* ``g(a, b, u) = sat(b + a)`` for ``u = 0`` and ``sat(b - a)`` for ``u = 1``,
  with ``sat`` limiting to -127 to 127.
* Channel LLRs are saturated to -127 to 127 on entry. Internal LLRs are
  8 bits. Path metrics are 12 bits, unsigned, and every addition saturates
  at 4095. Every metric increment is zero or positive, so the order in which
  a sum is accumulated never changes the saturated result. These widths cost
  less than 0.25 dB at 1 % BLER against a floating-point list-8 decoder
  (``bler.rst``).
* The hard decision ``h(a)`` is 1 for ``a < 0`` and 0 otherwise.

Node tree
~~~~~~~~~

The node tree depends only on the frozen mask, so it is built once per
decode. The walk starts at the root. For a subtree of ``s`` leaves, the first
row of the table below whose condition holds makes the whole subtree one
node. If none holds, the walk descends into the left child and then into the
right child.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Node
     - Size ``s``
     - Leaves of the subtree
   * - rate-0
     - any
     - every leaf frozen
   * - rate-1
     - 2 to 32
     - every leaf information
   * - repetition
     - 2 to 32
     - only the last leaf information
   * - SPC
     - 4 to 32
     - only the first leaf frozen
   * - information leaf
     - 1
     - an information leaf

At ``s = 2`` the repetition and SPC conditions describe the same code, and
the table order makes such a node a repetition node. A frozen leaf is a
rate-0 node of size 1. For example, eight leaves frozen as ``F F F I F I I I``
(``F`` frozen, ``I`` information) that are not all one node give a
repetition node of size 4 followed by an SPC node of size 4.

Node decisions
~~~~~~~~~~~~~~

The decoder computes a node's LLRs ``a_0 .. a_(s-1)`` with ``f`` and ``g``
as above and decides the node's codeword bits ``x_0 .. x_(s-1)``, which are
the node's partial sums. The node's information bits are ``u = x G_s`` over
GF(2), taken at the node's information leaves in ascending order and
appended to the path's decisions. A repetition node gives its one bit and an
SPC node gives ``u_1 .. u_(s-1)``.

The reliability order of a node on a path is its positions sorted by
``|a_i|`` ascending, ties to the lower ``i``. We call them ``p_0, p_1, ..``
(``p_0`` is the least reliable). Every path has its own LLRs and so its own
order.

A split forms two candidates from every active path ``l``: candidate ``2l``
keeps the path's bits (the unflipped candidate) and candidate ``2l + 1``
takes the change that the node's rule gives (the flipped candidate). The
candidates are sorted by metric, then candidate index, ascending, which sends
ties to the lower path index and then to the unflipped candidate. The first
``min(2 x active, 8)`` survive, and the candidate of rank ``r`` becomes path
``r``. It inherits its parent's LLRs, partial sums, decisions, node bits
``x``, reliability order and parity flag. The LLR memories use lazy pointer
copy, so this costs no copying of LLRs. The sort takes at most 16
candidates.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Node
     - Rule for every active path
   * - rate-0
     - ``x = 0``. The metric grows by the sum of ``|a_i|`` over every ``i``
       with ``a_i < 0``. There is no split.
   * - information leaf
     - One split. The unflipped candidate decides ``u = h(a_0)`` with
       unchanged metric, the flipped one ``u = 1 - h(a_0)`` with the metric
       plus ``|a_0|``.
   * - rate-1
     - ``x_i = h(a_i)`` at first, then ``min(7, s)`` splits on ``p_0`` to
       ``p_(min(7, s) - 1)`` in that order. The flipped candidate of the
       split on ``p_t`` inverts ``x_(p_t)`` and adds ``|a_(p_t)|``.
   * - repetition
     - The costs are ``P_0``, the sum of ``|a_i|`` over ``a_i < 0``, and
       ``P_1``, the sum of ``|a_i|`` over ``a_i > 0``. Both fit 12 bits
       (``32 x 127 = 4064``). The preferred bit ``v`` is 1 when ``P_1 < P_0``
       and 0 otherwise. One split: the unflipped candidate takes ``x_i = v``
       for every ``i`` with the metric plus ``P_v``, the flipped one
       ``x_i = 1 - v`` with the metric plus ``P_(1-v)``.
   * - SPC
     - ``x_i = h(a_i)`` at first. If the parity ``q`` (XOR of every
       ``h(a_i)``) is 1, ``x_(p_0)`` is inverted and the metric grows by
       ``|a_(p_0)|``. The path's parity flag ``c`` starts at ``q`` and marks
       ``x_(p_0) != h(a_(p_0))``. Then come ``min(8, s - 1)`` splits on
       ``p_1`` to ``p_(min(8, s - 1))`` in that order. The flipped candidate
       of the split on ``p_t`` inverts both ``x_(p_t)`` and ``x_(p_0)``,
       inverts ``c``, and adds ``|a_(p_t)| + |a_(p_0)|`` when ``c`` was 0
       and ``|a_(p_t)| - |a_(p_0)|`` when ``c`` was 1.

Every SPC candidate has even parity, and its metric increment is never
negative because ``|a_(p_t)| >= |a_(p_0)|``. The bit ``p_0`` is never split
on by itself because it carries the parity, so an SPC node of eight bits or
fewer splits ``s - 1`` times and a larger one eight times. The information
leaf is a rate-1 node of size 1, and a tree of leaves only decodes exactly
like the plain list decoder.

The rules need a minimum search or a sum over at most 32 LLRs of one path,
a sort of 16 candidates and no division. The rate-0 sum of a node larger
than 32 is accumulated over several passes of the processing elements.

At the end, the eight paths are sorted by metric, then path index, and sent
best first. Each carries its ``K`` decisions at the information positions
in ascending position order (bit ``k`` is the ``k``-th information bit) and
its metric. ``K >= 36`` always leaves eight active paths.

Two decoder instances sit behind the dispatcher. It sends each prepared
candidate to an idle decoder first, and to a spare input buffer only when
both are busy (there is one input buffer more than there are decoders). The
paths leave in sequence-number order, so a decoder that finishes early waits
until the older candidate's paths are out.

CRC check and results
---------------------

``kpd_crc`` pops the descriptor of every decode from its 16-entry queue,
which the scheduler fills as it issues. For every path in the order
received:

1. The decisions ``c'_0 .. c'_(K-1)`` are deinterleaved to ``c`` with the
   164-entry pattern of TS 38.212 section 5.3.1.1: the entries ``p`` of the
   pattern with ``p >= 164 - K``, in table order, give ``c_(p - 164 + K) = c'_k``
   for the ``k``-th such entry.
2. ``c`` is ``a'_0 .. a'_(A'-1)`` followed by 24 parity bits, ``A' = K - 24``.
   The CRC (CRC24C of TS 38.212 section 5.1) is computed over 24 ones
   followed by ``a'`` (section 7.3.2). The difference of the received and the
   computed parity is ``z_0 .. z_23``.
3. The path passes if ``z_0 .. z_7`` are zero, the value ``r = z_8 .. z_23``
   (``z_8`` the MSB) equals the value of a valid RNTI in the snapshot whose
   type is in the decode's RNTI-type mask, and a size qualifies. The
   lowest-indexed such RNTI is the match, and only its type is tried in
   step 4.
4. A size ``s`` of the decode's size mask qualifies when its RNTI-type mask
   holds the matched type and ``a'_j = 0`` for ``A_s <= j < A'``. The
   lowest-indexed qualifying size is reported.

The first passing path is the result. Its payload is ``a'_0 .. a'_(A_s - 1)``.
The margin is the lowest metric among the other seven paths minus the
winner's, saturated to the 12-bit signed range. The reported set is the
first set, in priority order (CSS before USS, then ascending index), of
the decode's set mask whose RNTI-type mask holds the matched type. A decode
with no passing path is a miss.

Every decode gives one verdict to the scheduler, hit or miss. Results wait
in a 16-entry queue ahead of the four-beat output stage. When the queue is
full the check stalls, and the stall backs up through the decoders.

Resets
------

``rst_n`` resets every unit. ``CTRL.DP_RESET`` resets every unit except
``kpd_cfg`` and the output stage of ``kpd_crc``, which finishes a started
beat set and then idles. Ready signals at the LLR port and valid signals at
the result port are gated by the reset that covers them, so no transfer is
taken while the logic behind the port is in reset.

Unit interfaces
---------------

Every channel with ``valid`` and ``ready`` transfers on a cycle where both
are high, and ``valid`` never waits for ``ready``. Payload is held while
``valid`` is high and ``ready`` low. A signal called ``*_en`` or a pulse
interface without ``ready`` is always accepted. The Verilog top level,
``kpd_top.v``, is the reference for names and widths.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Channel
     - Content and rules
   * - plan request (cfg to plan)
     - ``plan_req_cells`` (cells ticked in one cycle) with each cell's frame,
       slot and BWP. Valid/ready. ``tick_pending`` shows cells whose tick is
       not yet taken. ``act_copy_cells`` shows cells whose copy is running
       or is still to run for a request already offered. The planner reads
       none of their words while it is high.
   * - active bank read (plan to cfg)
     - ``act_rd_en`` and address, data in the next cycle. Never stalled.
   * - window (plan to llrbuf)
     - Cell, context, slot, first and last symbol. Valid/ready. Ready is
       low only while the context still has a window in ``kpd_llrbuf``.
   * - commit (plan to sched)
     - Cell, context, C count, special count. Valid/ready. Zero counts
       cancel.
   * - descriptor and snapshot writes (plan to sched and crc)
     - Write enables with address and data, always accepted. RAM readers
       wait on a write.
   * - release (sched to plan)
     - Pulse with the freed context id ``cell x 8 + ctx``.
   * - cancel (sched to llrbuf)
     - Pulse with cell and context, one cycle after the commit and one
       cycle before the release. It reaches the beats a cycle later.
   * - progress (llrbuf to sched)
     - Pulse with cell, context, buffer bound, highest completed symbol and
       closed flag. The latest values stand.
   * - job (sched to gather)
     - Descriptor, CORESET geometry, buffer, sequence number and last-of-context
       flag. Valid/ready. The same transfer pushes the descriptor into the
       CRC queue, and the scheduler offers a job only while that queue is not
       full.
   * - row read (gather to llrbuf)
     - ``rd_valid``/``rd_ready`` with buffer and row. The row and its written
       bit return two cycles after the accepted request, flagged by
       ``rd_resp_valid``, and cannot be refused.
   * - buffer release (gather to llrbuf)
     - Pulse with the buffer, after the last read of the context's last job.
   * - gathered LLRs (gather to rr)
     - 16 descrambled 6-bit LLRs a beat in PDCCH order, first and last flags,
       K, AL and sequence number. The last beat of a candidate with
       ``E mod 16 != 0`` carries ``E mod 16`` LLRs from LLR 0. Valid/ready.
   * - channel LLRs (rr to scl)
     - 16 eight-bit channel LLRs and their 16 frozen flags a beat, codeword
       positions ``16 i`` to ``16 i + 15`` in beat ``i``, ``N / 16`` beats,
       with ``log2 N``, K and sequence number. Valid/ready.
   * - paths (scl to crc)
     - One path a beat, best first, eight beats a decode, the last flagged:
       decisions, metric, K, sequence number. Valid/ready.
   * - verdict (crc to sched)
     - Pulse with cell and context.

Targets and budgets
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Figure
   * - Clock
     - 450 MHz at the slow corner of ASAP7.
   * - Decode at N = 512, K = 164
     - Customer's limit 640 cycles from entering the decoder to the last
       path out. The design budget is 560.
   * - mu = 3 occasion, 20 decodes at N = 512
     - Last result within 7,600 cycles of the CORESET's last LLR.
   * - Four mu = 3 cells at their limits
     - Under 60 % of the 56,250-cycle slot with a decode in flight, no input
       backpressure.
   * - Plan
     - All windows of four simultaneous ticks published within 4,000 cycles.
   * - Rate recovery
     - At most 40 cycles after a candidate's last LLR.
   * - CRC check
     - At most 200 cycles a decode.
