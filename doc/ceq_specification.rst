kpd_ceq specification
=====================

This is the behaviour of ``kpd_ceq`` that the RTL and the reference model
both implement, bit for bit. Ports, registers and the stream formats are in
``ceq_interface.rst``.

Overview
--------

A beat of the RE stream is one group (four subcarriers) of one PRB for four
antennas. ``kpd_ceq_in`` checks each beat against the run in progress and
the CORESET's descriptor, and releases each PRB only when all three groups
have arrived. It passes the groups on as a stream of tokens, one a cycle,
with the flags that the later units need. ``kpd_ceq_dmrs`` computes the six
DMRS bits of each released PRB. ``kpd_ceq_est`` forms the least-squares (LS)
estimate at each DMRS RE, smooths it along frequency, interpolates it to the
payload REs and forms the noise samples. ``kpd_ceq_noise`` keeps the noise
variance of every cell and the LLR scale that follows from it.
``kpd_ceq_eq`` combines the antennas and scales to six-bit LLRs, and
``kpd_ceq_pack`` packs the LLRs into the engine's beats and holds them in the
output FIFO. ``kpd_ceq_cfg`` holds the registers and descriptors.

::

   RE stream ─► kpd_ceq_in ──► kpd_ceq_est ──► kpd_ceq_eq ──► kpd_ceq_pack ─► LLR stream
                 │   ▲  ▲         ▲    │            ▲              │
                 │   │  └ credit ─┼────┼────────────┼──────────────┘
                 └─► kpd_ceq_dmrs ┘    └─► kpd_ceq_noise ─► scale
   APB ─► kpd_ceq_cfg (registers, descriptors, COMMIT, counters) ─► irq

All rounding in this document is ``round(v / 2^k) = (v + 2^(k-1)) >> k`` for
``k >= 1`` with an arithmetic shift (round half up), and ``v`` itself for
``k = 0``. ``sat_n(v)`` clamps ``v`` to the range of an ``n``-bit signed
number. ``>>>`` is an arithmetic shift right, which rounds toward minus
infinity.

Runs and PRBs at the input
--------------------------

``kpd_ceq_in`` takes the RE stream one beat at a time. When no run is open,
a beat starts a run. When a run is open, a beat with another run key
(cell, slot, symbol, coreset) closes it first (a key change) and then starts
a new run. Run end, and ``tlast``, which counts as run end, close the run
after the beat.

At its first beat a run is checked. It is dropped whole when CTRL.ENABLE is
clear, when the cell is disabled in the active bank, or when the active
descriptor of its CORESET is not valid (CORESETs 12 to 15 have none). A
dropped run counts once in DROPPED_RUNS and sets IRQ_STATUS.DROPPED, and all
its beats are taken and dropped. Otherwise the run latches the cell's
antenna count and the whole descriptor, and nothing written later changes
them for this run.

In a run that is not dropped, each beat is compared with what is expected:

- with no PRB in progress, group 0 of a PRB above the previous PRB of the run
  (any PRB at the run's first beat);
- with a PRB in progress at group ``g``, group ``g + 1`` of the same PRB.

The PRB must also belong to the CORESET: ``p <= 274``, ``p >= first``,
``q = (p - first) div 6`` below 45 and bitmap bit ``q`` set. A beat that breaks any of these,
or run end (or ``tlast``) on group 0 or 1, is a framing error. The PRB in
progress is dropped and the run is closed at its last whole PRB. The rest of
its beats, up to run end, are taken and dropped. A key change closes the run
in the same way, and a key change on a run that is not dropped and had no
framing error is itself a framing error. A dropped run counts only in
DROPPED_RUNS. FRAMING counts at most once per run, and sets
IRQ_STATUS.FRAMING.

A PRB whose three groups arrived in order is whole. Each cell has a bitmap of
the 275 PRBs sent in its current symbol. A whole PRB whose bit is already set
is a copy: it is dropped, counts in OVERLAP and sets IRQ_STATUS.OVERLAP. A
whole PRB whose bit is clear sets it and is released to the pipeline. A
cell's bitmap is cleared after the cell's ``tlast`` beat, and at the first
beat of a run of the cell (processed or dropped) whose slot or symbol differ
from those of the bitmap.

Precoding units
~~~~~~~~~~~~~~~

The released PRBs of a run are split into precoding units. A released PRB
``p`` starts a new unit when it is the run's first released PRB, when the
previous released PRB of the run is not ``p - 1``, or, for precoder
granularity sameAsREG-bundle, when ``(p - first) mod w = 0``. ``w`` is the
bundle width in RBs, ``L / D`` when ``D`` divides ``L`` and 1 otherwise.
With allContiguousRBs only the first two rules apply. Because ``w`` divides
6 and bitmap groups are six RBs, the bundle boundaries counted from the
CORESET's first RB are the same whether bitmap holes are counted or not.

The last released PRB before a new unit, and the last released PRB of a run,
end their unit. ``kpd_ceq_in`` knows whether a PRB ends its unit only when
the run's next PRB is released or the run closes, so it holds a released PRB
until then. A copy in between does not end the hold, but it does end the
unit, because the next released PRB is then not adjacent.

DMRS RB index
~~~~~~~~~~~~~

The DMRS of PRB ``p`` is taken at RB index ``n = bwp_start + p`` when the
descriptor's reference point is common RB 0, and ``n = p - first`` when it
is the CORESET's first RB (CORESET 0). ``n`` is at most 4,095 + 274, so 13
bits.

Symbol close
~~~~~~~~~~~~

The input beat with ``tlast`` closes the cell's symbol. When that beat is
group 2 of a whole PRB that is released (not a copy), the PRB carries the
close and the packer sets ``tlast`` on its last LLR beat. Otherwise
(the beat was dropped, it broke the framing, or its PRB was a copy) the
input releases a close marker in its place, which carries the lowest PRB
whose bit in the cell's bitmap is clear, taken before the bitmap is cleared.
The packer turns the marker into a REG of zero LLRs at that PRB, with
``tlast`` on its second beat. If every bit is set, the marker carries no
PRB, and no beat is sent for it.

Each ``tlast`` beat of a cell starts the cell's noise update (below),
whether or not the cell was enabled or the run dropped.

DMRS sequence
-------------

The DMRS of a CORESET symbol follows TS 38.211, section 7.4.1.3.
``c_init = (2^17 (14 n_s + l + 1)(2 N_ID + 1) + 2 N_ID) mod 2^31``, with
``n_s`` the slot field, ``l`` the symbol field and ``N_ID`` the descriptor's
scrambling identity. ``c(i)`` is the length-31 Gold sequence of
TS 38.211, section 5.2.1 with that ``c_init``: ``x1`` starts as 1 followed by
thirty zeros, ``x2`` starts as the bits of ``c_init``, and
``c(i) = x1(i + 1600) xor x2(i + 1600)``.

Group ``g`` of a PRB with RB index ``n`` uses the bits
``b0 = c(6n + 2g)`` and ``b1 = c(6n + 2g + 1)``, and the signs
``s0 = 1 - 2 b0`` and ``s1 = 1 - 2 b1``. The DMRS symbol is
``r = (s0 + j s1) / sqrt(2)``.

``kpd_ceq_dmrs`` reaches offset ``1600 + 6n`` by a pipelined jump of both
Gold registers: one stage per bit of the 15-bit distance, each applying a
constant GF(2) matrix when its bit is set. It takes a new PRB every cycle, so
run starts and PRB gaps cost nothing. The result is the six bits
``c(6n)`` to ``c(6n + 5)``.

Channel estimate
----------------

The estimator works on one precoding unit at a time and on each antenna
below the run's antenna count ``A`` (1, 2 or 4). The DMRS REs of a unit are
numbered ``j = 0 .. J - 1`` in frequency order, three per PRB, so DMRS
``j = 3u + g`` sits in group ``g`` of the unit's ``u``-th PRB. Every value
below is per antenna, with real and imaginary parts handled alike.

LS estimate
~~~~~~~~~~~

With ``y`` the DMRS RE (real ``yI``, imaginary ``yQ``), the LS estimate
``y conj(r)`` up to the factor ``1/sqrt(2)`` is one add or subtract per part.
The block keeps half of it, rounded, as a 16-bit value::

   vI = s0 yI + s1 yQ            vQ = s0 yQ - s1 yI
   LS = sat_16(round(v / 2))     (each part)

Smoothing
~~~~~~~~~

The smoothing width ``W`` is 1, 3, 5 or 7 DMRS REs, centred, and truncated at
the unit's edges. With ``h = (W - 1) / 2``, the window of ``j`` is every
``i`` of the unit with ``|i - j| <= h``, ``m`` REs in all (1 to 7). The
window sum ``S(j)`` (19 bits) is normalized by a constant reciprocal::

   R(m) = round(2^15 / m) = 32768, 16384, 10923, 8192, 6554, 5461, 4681   (m = 1 .. 7)
   H(j) = sat_16(round(S(j) R(m) / 2^15))

Interpolation
~~~~~~~~~~~~~

The payload REs of group ``g`` (DMRS ``j``) are its REs 0, 2 and 3. RE 0 lies
three subcarriers after DMRS ``j - 1`` and one before DMRS ``j``, RE 2 one
after DMRS ``j`` and three before ``j + 1``, RE 3 two after ``j``. Their
estimates are::

   RE 0:  j = 0      ->  H(0)
          otherwise  ->  round((H(j-1) + 3 H(j)) / 4)
   RE 2:  j = J - 1  ->  H(j)
          otherwise  ->  round((3 H(j) + H(j+1)) / 4)
   RE 3:  j = J - 1  ->  H(j)
          otherwise  ->  round((H(j) + H(j+1)) / 2)

The results fit 16 bits. This is linear interpolation with the edge REs of
a unit taking the nearest DMRS.

Noise samples
~~~~~~~~~~~~~

Each pair of adjacent DMRS REs ``j - 1`` and ``j`` of a unit gives one noise
sample per antenna below ``A``::

   d = LS(j) - LS(j-1)               (each part, 17 bits)
   q = dI^2 + dQ^2                   (33 bits, unsigned)

The samples of a unit with one DMRS RE are none. Copies and broken PRBs never
produce samples, because they never enter the pipeline.

Noise tracker and LLR scale
---------------------------

Each cell sums its noise samples and counts them. At each ``tlast`` of the
cell, once the samples of every PRB released before it are in the sums, the
tracker updates and the sums restart from zero. If the count is 0 the
variance stays as it was. Otherwise::

   measured = min(floor(sum / (2 count)), 2^32 - 1)
   next     = sigma2 + ((measured - sigma2) >>> alpha)
   sigma2   = max(next, F)

``F = max(NOISE_FLOOR, 1)``. When ``next < F`` the update sets
IRQ_STATUS.FLOOR. ``sum`` is 45 bits and ``count`` at most 3,296, so 12 bits.
``sigma2`` is 32 bits unsigned. The tracker of a cell starts from
``max(NOISE_INIT, F)`` when a COMMIT copy enables the cell. This start never
sets FLOOR. The tracker keeps its value over later copies, over CTRL.ENABLE
and over a disable. After reset it is 0 and the cell is disabled.

``alpha`` is the cell's active value when the ``tlast`` beat is taken, after
any copy that the beat triggers. A copy triggered by the cell's next run
can reach the tracker before the close does, and its ``alpha`` applies
only from the next update.

The LLR scale is a mantissa ``M`` (16 bits, unsigned) and a shift ``e``
(0 to 47), so that ``M 2^-(15 + e)`` is close to ``X / (256 sigma2)`` with
``X`` the cell's LLR_SCALE. With ``Q(e) = floor(X 2^(7 + e) / sigma2)``:

- if ``X = 0`` or ``sigma2 = 0`` (a cell that was never enabled), ``M = 0``
  and ``e = 0``;
- if ``Q(0) >= 2^15``, ``e = 0`` and ``M = min(Q(0), 65535)``;
- otherwise ``e`` is the least value in 1 to 47 with ``Q(e) >= 2^15``, and
  ``M = Q(e)``;
- if there is none, ``e = 47`` and ``M = Q(47)``.

Because ``X >= 1`` and ``sigma2 < 2^32`` when the scale is not 0, ``e`` is
never above 40 in practice. The equalizer takes every ``e`` up to 47.

LLR_SCALE resets to 0x0800. The equalizer's ``llr`` (below) is then about
``8 z / sigma2``, four times the exact LLR ``2 z / sigma2`` of the
fixed-point values. We took 0x0800 from the LLR_SCALE sweep of the accuracy
run, where it needed the least Es/N0 at 1 % BLER (kpd_ceq accuracy, section
LLR_SCALE).

The scale is recomputed after every tracker update and after every COMMIT
copy of the cell, from the active LLR_SCALE. Both divisions are exact floor
divisions, done without a divide operator (iterative, radix 2 or higher).

A copy that enables a cell also clears the cell's sums and count. An update
whose close reaches the tracker after such a copy therefore finds a count of
0 and changes nothing, so the result is the same whichever of the two comes
first.

Each ``tlast`` beat and each copy is one request to the tracker of its cell,
and the tracker answers each with one ``update_done`` pulse, in request
order for the cell. In one cycle the samples come first, then a close, then a
copy. One scale computation can answer several requests of a cell, each with
its own pulse. ``kpd_ceq_in`` counts the requests of each cell that are
not yet answered, and STATUS shows a cell's update as pending while that
count is not 0.

A run's LLRs use the scale in force when the run's first beat is taken:
after every update started by an earlier ``tlast`` of the cell and every
earlier copy. ``kpd_ceq_in`` holds the first beat of a run of a cell while
that cell's update or recompute is pending, and takes the cell's ``M`` and
``e`` as the beat leaves its wait. The scale then travels with every token
of the run, so an update or copy that lands while the run is in the
pipeline changes none of its LLRs. The tracker drives the new scale no
later than the cycle of the ``update_done`` pulse that answers the request.
The update after a ``tlast`` is done within 64 cycles of the ``tlast`` beat
being taken, and a recompute after a copy within 32 cycles of the copy, so a
symbol's first run waits at most 64 cycles, or 96 when a COMMIT copy lands
on it.

Equalizer
---------

For each payload RE with received values ``y_a`` and estimates ``H_a`` of
antennas ``a < A``, maximum-ratio combining gives::

   zI = sum_a (HI_a yI_a + HQ_a yQ_a)
   zQ = sum_a (HI_a yQ_a - HQ_a yI_a)      (35 bits each, exact)

Each part is then scaled and saturated::

   t   = sat_16(round(z / 2^e))
   llr = round(t M / 2^15)
   LLR = sat_6(llr), except that -32 is sent as -31

so the LLRs lie in -31 to 31. An LLR with ``llr`` outside -31 to 31 is
saturated and counts once in the cell's SATURATED_LLRS. The real part gives
the even LLR of the RE, the imaginary part the odd one. A positive LLR is
bit 0, which matches the QPSK mapping of TS 38.211, section 5.1.3 (the test
bench checks the signs with py3gpp's ``nrSymbolDemodulate``).

The equalizer does one multiply per pipeline stage: the 16 by 16 products of
the combining, then the 16 by 16 product with ``M``.

Packing
-------

The packer takes the payload REs of the released PRBs of a run in order,
nine per PRB (payload index ``3g + 0, 1, 2`` for REs 0, 2 and 3 of group
``g``), and fills beats of eight REs. A beat is sent when it is full, and
sent short after the last RE of a PRB when the run's next released PRB is not
the adjacent PRB ``p + 1``, or when the PRB is the run's last released PRB.
Its ``reg`` and ``re`` are those of its first RE. LLRs past ``2 nre`` are
zero.

``tlast`` is set on the last beat of a PRB that carries the symbol close. A
close marker with a PRB ``z`` becomes two beats of zero LLRs: ``reg = z``,
``re = 0``, ``nre = 8``, then ``reg = z``, ``re = 8``, ``nre = 1`` with
``tlast``.

Flow control and ordering
-------------------------

The output FIFO has 128 beats. ``kpd_ceq_in`` holds a credit counter that
starts at 128. It takes a beat only while the counter is at least 2, and
reserves one credit for the beat, or two for a beat with ``tlast``. A beat
that is dropped at the input returns its credits a few cycles later, when the
framing stage has decided (a dropped ``tlast`` beat keeps two for its close
marker). Each released group carries its
credits to the packer, and a close marker carries two. When the packer has
packed a token, it keeps one credit for every beat that the token starts (two
for a close marker with a PRB) and returns the rest at once. It returns the
kept credits as the beats leave the FIFO. A run of ``k`` groups starts at most
``k`` beats, so the FIFO never overflows. Returning the unused credits only
at the end of a run would not work, because a run of more than about 68
contiguous PRBs would use up the 128 credits before its end. ``kpd_ceq_in`` lowers ``s_axis_re_tready`` for want of
credit only while the output is backpressured.

The units after ``kpd_ceq_in`` never stall. ``kpd_ceq_est`` holds the groups
of a unit in order until the groups up to four DMRS REs ahead have arrived
or the unit has ended, because the estimate of a payload RE needs them. It
then passes one group a cycle on to a fixed-latency pipeline. Nothing is
dropped, duplicated or reordered after ``kpd_ceq_in``, so the output order
is the input order.

The plan puts a fixed-latency pipeline right after ``kpd_ceq_in``. The
estimator's look-ahead needs the next PRB of a unit, which may come any
number of cycles later, so the one place where a group waits for data is
the estimator's in-order queue. Tokens reach it after a fixed delay equal to
the DMRS latency, so a blocked head has at most three groups of its unit
behind it, and the queue never holds more than five groups. It drains at one
group a cycle.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Design target
   * - Throughput
     - One beat a cycle while ``m_axis_llr_tready`` is high, with any pattern
       of runs, PRB gaps and bitmap holes. ``s_axis_re_tready`` is low only
       for output backpressure and for a noise-update wait of at most 64
       cycles per symbol of a cell.
   * - Latency
     - The last LLR beat of a run is valid within 64 cycles of the run's
       last beat being taken.
   * - Load
     - Four mu = 3 cells, each with 3-symbol CORESETs of 270 PRBs and four
       antennas, sent symbol by symbol: the last LLR of each symbol leaves
       within 64 cycles of its last input beat.
   * - Accuracy
     - The fixed-point model feeding the engine's model is within 0.25 dB at
       1 % BLER of the same estimator in floating point feeding a
       floating-point list-8 decoder.
   * - Clock
     - 450 MHz at the slow corner.

Configuration
-------------

``kpd_ceq_cfg`` holds the registers, the shadow bank and the active bank of
every cell's settings and descriptors in flops, and copies one cell's shadow
to its active bank in one cycle. The COMMIT bit of a cell stays set from the
write until the copy.

``kpd_ceq_in`` decides when a copy happens. It keeps, per cell, the slot of
the cell's previous run and whether there was one. A run counts when its
first beat is taken while CTRL.ENABLE is set and the cell is enabled in the
active bank, after any copy that the beat triggers. The first beat of a run
taken in cycle ``b`` triggers the copy of its cell in cycle ``b + 1`` when
COMMIT is pending in cycle ``b + 1`` (a COMMIT write that completed in cycle
``b`` or earlier) and the cell has had a run with a different slot. The run
then uses the new active bank. A cell with a pending COMMIT and no previous
run is copied in the cycle after the COMMIT write. While a first beat of
the cell is held at the input, the copy waits until the cycle after the beat
leaves the hold. A first beat that is held at the input for its cell's
update was still taken in cycle ``b``, so its run already counts, and a
COMMIT written during the hold waits for the next slot boundary, unless
CTRL.ENABLE is cleared during the hold, when it is copied in the cycle
after the beat leaves. CTRL.ENABLE is judged at the same point. A CTRL write
that completes in cycle ``b`` comes before the first beat, and a write during
the hold does not change whether the run is processed. The previous run is
forgotten when CTRL.ENABLE is cleared, a clear during the hold included, and
when the cell is disabled in the active bank.

An APB write to the shadow bank takes effect at the end of its access
cycle, so a write that completes in cycle ``b`` is in a copy made in cycle
``b + 1``.

Counters count one event a cycle at most, except SATURATED_LLRS, which adds
up to six a cycle. A counter written in the cycle of an event reads 0
afterwards.

Unit ports
----------

Every unit has ``clk`` and ``rst_n``. Flat buses hold one field per cell
(``c``) or per descriptor (``12 c + k``) at the field width times that index.
A group token is valid for one cycle and there is no ready: the units after
``kpd_ceq_in`` take a token in every cycle.

.. list-table:: ``kpd_ceq_in``
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axis_re_*``
     - in
     -
     - The RE stream (tvalid, tready, tdata, tuser, tlast).
   * - ``ctrl_enable``
     - in
     - 1
     - CTRL.ENABLE.
   * - ``cell_active``
     - in
     - 4 x 55
     - Active cell settings (``KPD_CEQ_C_*`` fields).
   * - ``desc_active``
     - in
     - 48 x 91
     - Active descriptors (``KPD_CEQ_D_*`` fields).
   * - ``commit_pending``
     - in
     - 4
     - COMMIT bits.
   * - ``commit_take``
     - out
     - 4
     - Copy cell ``c`` now (one-cycle pulse).
   * - ``update_done``
     - in
     - 4
     - Noise update or recompute of cell ``c`` finished (pulse).
   * - ``scale_mant``, ``scale_shift``
     - in
     - 4 x 16, 4 x 6
     - ``M`` and ``e`` per cell, from ``kpd_ceq_noise``.
   * - ``credit_return``
     - in
     - 8
     - Credits returned by the packer this cycle.
   * - ``grp_valid``
     - out
     - 1
     - A token this cycle.
   * - ``grp_marker``
     - out
     - 1
     - The token is a close marker (``grp_prb`` is the zero REG's PRB,
       ``grp_zero_valid`` says whether there is one).
   * - ``grp_zero_valid``
     - out
     - 1
     - The marker has a PRB.
   * - ``grp_cell``, ``grp_slot``, ``grp_symbol``, ``grp_prb``, ``grp_group``
     - out
     - 2, 7, 4, 9, 2
     - Location of the group.
   * - ``grp_data``
     - out
     - 512
     - The beat's four REs of every antenna, as at the input.
   * - ``grp_run_start``, ``grp_unit_start``
     - out
     - 1
     - First group of the run, of the unit.
   * - ``grp_unit_end``, ``grp_run_end``
     - out
     - 1
     - Last group of the unit, of the run.
   * - ``grp_adjacent``
     - out
     - 1
     - On group 2: the run's next released PRB is ``grp_prb + 1``.
   * - ``grp_tlast``
     - out
     - 1
     - On group 2 or a marker: the symbol close.
   * - ``grp_antennas``, ``grp_width``
     - out
     - 2, 2
     - Run's antenna code and smoothing code ``W``.
   * - ``grp_scale_mant``, ``grp_scale_shift``
     - out
     - 16, 6
     - Run's ``M`` and ``e``, taken as its first beat leaves the input
       register. A marker carries 0.
   * - ``grp_credit``
     - out
     - 2
     - Credits the token carries.
   * - ``dmrs_req_valid``
     - out
     - 1
     - With group 0 of each released PRB.
   * - ``dmrs_req_slot``, ``dmrs_req_symbol``, ``dmrs_req_nid``, ``dmrs_req_rb``
     - out
     - 7, 4, 16, 13
     - ``n_s``, ``l``, ``N_ID`` and ``n`` of the PRB.
   * - ``ev_dropped``, ``ev_framing``, ``ev_overlap``
     - out
     - 4
     - Counter events per cell (pulses).
   * - ``run_open``, ``update_pending``
     - out
     - 4
     - STATUS fields.
   * - ``close_alpha``
     - out
     - 4 x 4
     - ``alpha`` of each cell as the cell's last ``tlast`` beat left the
       input register, for the noise update of that ``tlast``.

.. list-table:: ``kpd_ceq_dmrs``
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``req_valid``, ``req_slot``, ``req_symbol``, ``req_nid``, ``req_rb``
     - in
     - 1, 7, 4, 16, 13
     - One PRB a cycle at most.
   * - ``ref_valid``, ``ref_bits``
     - out
     - 1, 6
     - ``c(6n)`` in bit 0 to ``c(6n+5)`` in bit 5, exactly
       ``KPD_CEQ_DMRS_LATENCY`` cycles after the request.

.. list-table:: ``kpd_ceq_est``
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``grp_*``
     - in
     -
     - The token stream of ``kpd_ceq_in`` (all fields but ``grp_zero_valid``
       are used as needed).
   * - ``ref_valid``, ``ref_bits``
     - in
     - 1, 6
     - From ``kpd_ceq_dmrs``.
   * - ``est_valid``, ``est_marker``, ``est_zero_valid``
     - out
     - 1
     - A token, a close marker, the marker's PRB is valid.
   * - ``est_cell``, ``est_slot``, ``est_symbol``, ``est_prb``, ``est_group``
     - out
     - 2, 7, 4, 9, 2
     - Location.
   * - ``est_run_start``, ``est_run_end``, ``est_adjacent``, ``est_tlast``
     - out
     - 1
     - Flags passed on.
   * - ``est_antennas``, ``est_credit``, ``est_scale_mant``, ``est_scale_shift``
     - out
     - 2, 2, 16, 6
     - Passed on.
   * - ``est_payload``
     - out
     - 384
     - ``y`` of payload RE ``r`` (0, 1, 2 for REs 0, 2, 3) of antenna ``a``
       at lane ``3a + r``, 32 bits each, real part low.
   * - ``est_channel``
     - out
     - 384
     - ``H`` of the same REs, same layout.
   * - ``noise_valid``, ``noise_cell``
     - out
     - 1, 2
     - Noise samples this cycle.
   * - ``noise_sum``, ``noise_count``
     - out
     - 35, 3
     - Sum of this cycle's samples (up to four) and their number.
   * - ``noise_close``
     - out
     - 1
     - With ``noise_cell``: every sample released before the cell's ``tlast``
       has been sent. It comes in the cycle of the samples of the token that
       carries the close, and those samples belong to the closed sums.

.. list-table:: ``kpd_ceq_noise``
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``noise_valid``, ``noise_cell``, ``noise_sum``, ``noise_count``, ``noise_close``
     - in
     -
     - From ``kpd_ceq_est``.
   * - ``cell_active``, ``noise_floor``
     - in
     - 4 x 55, 32
     - Active settings, with ``alpha`` replaced by ``close_alpha`` of
       ``kpd_ceq_in``, and NOISE_FLOOR.
   * - ``commit_take``
     - in
     - 4
     - A copy is made this cycle. The new active settings are seen from the
       next cycle.
   * - ``update_done``
     - out
     - 4
     - Update or recompute finished (pulse).
   * - ``scale_mant``, ``scale_shift``
     - out
     - 4 x 16, 4 x 6
     - ``M`` and ``e`` per cell.
   * - ``noise_est``
     - out
     - 4 x 32
     - ``sigma2`` per cell.
   * - ``ev_floor``
     - out
     - 4
     - Clamped to the floor (pulse).

.. list-table:: ``kpd_ceq_eq``
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``est_*``
     - in
     -
     - From ``kpd_ceq_est``. Each token is scaled with its own
       ``est_scale_mant`` and ``est_scale_shift``.
   * - ``eq_valid``, ``eq_marker``, ``eq_zero_valid``
     - out
     - 1
     - A token, a close marker, marker PRB valid.
   * - ``eq_cell``, ``eq_slot``, ``eq_symbol``, ``eq_prb``, ``eq_group``
     - out
     - 2, 7, 4, 9, 2
     - Location.
   * - ``eq_run_end``, ``eq_adjacent``, ``eq_tlast``, ``eq_credit``
     - out
     - 1, 1, 1, 2
     - Passed on.
   * - ``eq_llr``
     - out
     - 36
     - LLRs ``2r`` and ``2r + 1`` of payload RE ``r`` of the group at bits
       ``12r+5:12r`` and ``12r+11:12r+6``.
   * - ``ev_saturated``, ``ev_saturated_cell``
     - out
     - 3, 2
     - LLRs saturated in this group (0 to 6) and their cell.

.. list-table:: ``kpd_ceq_pack``
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``eq_*``
     - in
     -
     - From ``kpd_ceq_eq``.
   * - ``m_axis_llr_*``
     - out
     -
     - The LLR stream.
   * - ``credit_return``
     - out
     - 8
     - Credits returned this cycle.

.. list-table:: ``kpd_ceq_cfg``
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_apb_*``
     - in, out
     -
     - APB4.
   * - ``ctrl_enable``, ``noise_floor``
     - out
     - 1, 32
     - CTRL.ENABLE and NOISE_FLOOR.
   * - ``cell_active``, ``desc_active``
     - out
     - 4 x 55, 48 x 91
     - Active banks.
   * - ``commit_pending``
     - out
     - 4
     - COMMIT bits.
   * - ``commit_take``
     - in
     - 4
     - Copy now.
   * - ``run_open``, ``update_pending``
     - in
     - 4
     - STATUS fields.
   * - ``ev_dropped``, ``ev_framing``, ``ev_overlap``, ``ev_floor``
     - in
     - 4
     - Counter and interrupt events.
   * - ``ev_saturated``, ``ev_saturated_cell``
     - in
     - 3, 2
     - Saturation count.
   * - ``noise_est``, ``scale_mant``, ``scale_shift``
     - in
     - 4 x 32, 4 x 16, 4 x 6
     - For NOISE_EST and NOISE_SCALE.
   * - ``irq``
     - out
     - 1
     - Interrupt.
