kpd_ldpc accuracy
=================

We measure what the fixed-point arithmetic of ``kpd_ldpc`` costs in TB error
rate. The same noisy TBs go through two decoders. The bit-true model
(``dv/ldpc/model``) takes 8-bit LLRs and does the rate recovery, the
combining pass and the layered normalized min-sum decoder of the
specification, bit for bit. The floating-point decoder
(``dv/ldpc/model/float_decoder.py``) takes the exact LLRs and runs the same
algorithm without quantization or saturation: the same row order file
(``rtl/ldpc/tables/ldpc_row_order.txt``), the same rows decoded, factor
0.75, at most 8 iterations and the same early termination rule. The design
target is a gap of at most 0.25 dB at 1 % TB error rate. py3gpp's
``nrLDPCDecode`` is decoded on some of the same TBs as an independent
cross-check.

``make ldpc-accuracy`` runs everything below. It is not part of
``make check``. Its log, with the per-point tables, is
``build/ldpc_accuracy/accuracy.log``, and ``build/ldpc_accuracy/results.txt``
is a copy of it. Each
finished chunk of TBs is kept in ``build/ldpc_accuracy/chunks`` under a
hash of the model binary, the row order, the scripts and the package
versions, so a stopped run resumes where it was and a changed input starts
afresh. ``LDPC_ACCURACY_CAP`` sets the most TBs a point (1,000),
``LDPC_ACCURACY_SEED`` the seed and ``LDPC_ACCURACY_WORKERS`` the worker
processes (4). ``make ldpc-accuracy-smoke`` runs only the checks of the
set-up and two noisy TBs a case, in a few seconds.

Set-up
------

.. list-table:: Cases
   :header-rows: 1
   :widths: 16 10 10 10 10 10 10 24

   * - Case
     - BG, Zc
     - TBS
     - K'
     - E
     - K'/E
     - Rows R
     - Transmissions
   * - ``bg1_r050``
     - 1, 384
     - 8,424
     - 8,448
     - 16,896
     - 0.500
     - 24
     - rv 0
   * - ``bg1_r090``
     - 1, 384
     - 8,424
     - 8,448
     - 9,388
     - 0.900
     - 5
     - rv 0
   * - ``bg2_r030``
     - 2, 104
     - 1,000
     - 1,016
     - 3,388
     - 0.300
     - 25
     - rv 0
   * - ``bg1_r090_rv02``
     - 1, 384
     - 8,424
     - 8,448
     - 2 x 9,388
     - 0.450
     - 38
     - rv 0, then rv 2 combined

Every TB is one CB, so a TB error is a CB error. All cases use QPSK, one
layer and the full buffer (TBS_LBRM = 0). In the combined case the rv 0 transmission is
written back (Lc = 294 words) and the rv 2 job combines with it (COMBINE,
stored length 294, Lc = 690). Both transmissions of a TB are sent at the
same Es/N0 with independent noise. Only the combined decode is counted, for
every TB, whether or not its rv 0 alone would have decoded.

TBs are encoded as the case generator does it (``gen_ldpc_case.py``: py3gpp
``nrCRCEncode``, ``nrCodeBlockSegmentLDPC``, ``nrLDPCEncode``,
``nrRateMatchLDPC``). Encoding a BG1 TB with py3gpp takes about half a
second, so the run encodes 32 random TBs of each size once and sends, for
each TB, the sum modulo 2 of a random subset of them. CRC attachment with
zero initial value, segmentation, encoding and rate matching are linear, so
such a sum is the encoded TB of the summed data bits. Every run checks one
sum a case against a direct encoding.

The channel is QPSK of unit symbol energy over AWGN, and Es/N0 is given per
symbol. Each bit sees ``y = (1 - 2b) / sqrt(2) + n`` with noise variance
``N0 / 2``, and its exact LLR is ``2 sqrt(2) y / N0``. The demapper of the
bit-true path gives ``clip(round(4 x LLR), -127, 127)`` (the scale is
discussed below). The floating-point path takes the exact LLRs.

Bit-true path. For one transmission the model's ``decodejob`` query derives
the job, recovers and combines the LLRs and decodes the CB. For the combined
case the model's ``recover`` query gives the accumulators of each
transmission, the script applies the combining pass of the specification
(``clamp(acc + stored, -127, 127)`` over the stored words, zero past Ncb')
and the model's ``decodecb`` query decodes the result with the CB
parameters that the model derives for the rv 2 job.

Floating-point path. The exact LLRs of every transmission are added into a
buffer of Ncb' values in compressed order, with the same index rule as the
model (checked against the model's ``recover`` on integer LLRs in every run),
and ``float_decoder.decode`` runs with Zc, K', F, Ncb', Lc and R as the
model derives them. Filler bits load as 10^6.

Both decoders run with early termination on and at most 8 iterations, as a
user would run the block. A TB is in error unless the decoder's K' hard
decisions equal the sent CB bits exactly, so an error that the CRC would
miss counts too.

The noise and the TBs are seeded per case, Es/N0 point and chunk of 50 TBs,
so every decoder and every setting of the sweeps sees the same TBs. A point
ends when both main curves (bit-true at scale 4 and float at 0.75) have 100
errors, or at 1,000 TBs. Each case starts with four points 0.1 dB apart
around the 1 % point found in short runs. Where a curve is not bracketed, or
the point after its crossing has no errors, the run adds a point outside or
in the middle, for up to four rounds. The 1 % point is interpolated linearly
in log BLER between the two points around it. Its error is estimated by
giving each of those two BLERs a relative error of one over the square root
of its error count and carrying that through the interpolation. The gap
between the two decoders is more precise than either crossing, because they
decode the same TBs.

Checks of the set-up
--------------------

Every run, the smoke run included, first checks the following and fails on
any difference:

- the model's derivation (Zc, F, k0', Lc) against the case generator's, for
  every transmission,
- one sum of basis TBs against a direct py3gpp encoding of its data,
- the floating-point rate recovery against the model's ``recover``,
- two noise-free TBs a case (the exact LLRs of the Es/N0 at the centre of
  the case's grid, without noise), which both decoders must return exactly,
  in the same number of iterations,
- one noisy TB a case through the model's whole block (a ``.stim`` case with
  the descriptor, the LLR beats and, for rv 2, the rv 0 write-back in the
  memory), whose TB bytes and iteration count must equal those of the query
  path,
- one noise-free TB of ``bg1_r050`` and ``bg2_r030`` through
  ``nrLDPCDecode``.

Results
-------

The figures below were measured by ``make ldpc-accuracy`` with seed 1, at
most 1,000 TBs a point and 100 errors to end a point. The run took 3,214 s
with four workers while other jobs loaded the machine to between five and
eleven times its core count. Every point ran the full 1,000 TBs, because
none had 100 errors on both main curves before then. The four first points
of every case bracketed both crossings, and no point was added. It decoded 16,000 TBs
through both decoders, 3,200 of them also at the four other demapper scales
and 1,600 at the two other factors, and 700 through ``nrLDPCDecode``.

.. list-table:: Es/N0 (dB) at 1 % TB error rate, demapper scale 4, factor 0.75
   :header-rows: 1
   :widths: 22 18 18 18 12

   * - Case
     - Bit-true model
     - Float decoder
     - Bit-true - float
     - Target met
   * - ``bg1_r050``
     - 1.756 (0.017)
     - 1.802 (0.018)
     - -0.046 (0.024)
     - yes
   * - ``bg1_r090``
     - 6.783 (0.015)
     - 6.753 (0.014)
     - 0.030 (0.021)
     - yes
   * - ``bg2_r030``
     - -0.717 (0.023)
     - -0.660 (0.020)
     - -0.058 (0.030)
     - yes
   * - ``bg1_r090_rv02``
     - 1.053 (0.012)
     - 1.093 (0.022)
     - -0.040 (0.025)
     - yes

The figures in parentheses are the one-sigma errors of the crossings, and
for the gap the two combined, which is an upper bound because the decoders
see the same TBs. Every gap is within the 0.25 dB target. The largest is
0.030 dB at rate 0.9, and in the other three cases the bit-true model needs
0.04 to 0.06 dB less than the float decoder. A crossing rests on 1,000 TBs
at each of the two points around it, with 2 to 9 errors at the point after
it. No gap is therefore resolved to better than about 0.03 dB, and each lies
within two of its sigmas of zero.

.. list-table:: TB errors in 1,000 TBs, bit-true model / float decoder
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Case, Es/N0 points (dB)
     - Point 1
     - Point 2
     - Point 3
     - Point 4
   * - ``bg1_r050``, 1.65 to 1.95
     - 77 / 185
     - 11 / 21
     - 2 / 5
     - 0 / 0
   * - ``bg1_r090``, 6.6 to 6.9
     - 192 / 110
     - 58 / 28
     - 7 / 4
     - 0 / 0
   * - ``bg2_r030``, -0.8 to -0.5
     - 29 / 51
     - 8 / 16
     - 2 / 5
     - 1 / 0
   * - ``bg1_r090_rv02``, 1.0 to 1.3
     - 38 / 37
     - 3 / 9
     - 0 / 0
     - 0 / 0

The points are 0.1 dB apart. The waterfalls are steep (about a decade in
0.1 dB for the BG1 cases), which is why a few errors at the point after the
crossing still place it to a few hundredths of a dB. Near the 1 % points
both decoders run 7 to 8 iterations on average, so early termination
saves little there. Saturation at the demapper is nil at scale 4 at every
point.

The bit-true model being ahead of the float decoder at rate 1/2, at rate
0.3 and in the combined case was already visible in the short runs. We
expect it to come from the fixed-point check node: ``floor(3 min / 4)``
rounds every message down, which acts like a small offset on top of the
factor, and magnitudes are clipped to 127. The factor sweep below shows
that a smaller float factor alone does not give the same gain, but the run
does not separate the two effects.

Cross-check with nrLDPCDecode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

py3gpp's ``nrLDPCDecode`` (py3gpp 0.6.0) is run with ``Normalized min-sum``,
factor 0.75 and 8 iterations on the floating-point soft buffer, with the
filler bits at 10^6 and untransmitted bits at 0. It differs from our
decoders in three ways. It decodes every row of the graph, not R, in
natural order, not the generated one, and it has no early termination.
Note that its default algorithm, ``Layered belief propagation``, is plain
min-sum without a factor in this version, so the named algorithm must be
asked for. It takes about 0.8 s a BG1 TB, so it decodes only the first 100
TBs (400 for BG2) of the highest point where the float decoder is above
2 %. The gap is read horizontally: the Es/N0 of that point less the Es/N0 at
which the float curve has the BLER that ``nrLDPCDecode`` measured.

.. list-table:: nrLDPCDecode against the float decoder on the same TBs
   :header-rows: 1
   :widths: 22 12 14 14 38

   * - Case
     - Es/N0 (dB)
     - nrLDPCDecode errors
     - Float errors
     - nrLDPCDecode - float
   * - ``bg1_r050``
     - 1.75
     - 12 / 100
     - 5 / 100
     - 0.080 dB at 12 % BLER
   * - ``bg1_r090``
     - 6.70
     - 3 / 100
     - 3 / 100
     - 0.005 dB at 3 % BLER
   * - ``bg2_r030``
     - -0.80
     - 27 / 400
     - 19 / 400
     - 0.024 dB at 6.8 % BLER
   * - ``bg1_r090_rv02``
     - 1.00
     - 7 / 100
     - 5 / 100
     - 0.045 dB at 7 % BLER

For ``bg2_r030`` and ``bg1_r090_rv02`` the BLER of ``nrLDPCDecode`` lies
above the float curve's first point, so the float curve was extrapolated
from its first two points. With 3 to 27 errors these gaps are good to about
0.05 dB. They show no disagreement larger than that between the float
decoder of the project and an independent implementation, and
``nrLDPCDecode`` is never the better of the two. Adding the gaps of the two
tables, the bit-true model needs 0.13 dB (rate 1/2), 0.08 dB (rate 0.3) and
0.09 dB (combined) less than ``nrLDPCDecode`` and 0.025 dB more at rate 0.9.
Note that the ``nrLDPCDecode`` gaps are read at 3 to 12 % BLER, not at 1 %.

LLR scale
---------

The bit-true path takes ``clip(round(s x LLR), -127, 127)`` with the exact
LLR defined above. We use ``s = 4`` for the main curves. It is the default of
the case generator's AWGN mode, and it is a fixed scale that a demapper
with a known noise variance can apply at every MCS. The run decodes the
first 200 TBs of every point also at ``s`` = 1, 2, 8 and 16 (the other
scales therefore rest on a fifth of the TBs of the main curve).

.. list-table:: Bit-true model, Es/N0 (dB) at 1 % TB error rate by demapper scale
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Case
     - s = 1
     - s = 2
     - s = 4
     - s = 8
     - s = 16
   * - ``bg1_r050``
     - above 1.95
     - 1.75 to 1.85
     - 1.756
     - 1.811
     - 1.817
   * - ``bg1_r090``
     - above 6.9
     - 6.8 to 6.9
     - 6.783
     - 6.7 to 6.8
     - 6.7 to 6.8
   * - ``bg2_r030``
     - above -0.5
     - -0.700
     - -0.717
     - -0.743
     - -0.736
   * - ``bg1_r090_rv02``
     - above 1.3
     - 1.1 to 1.2
     - 1.053
     - 1.068
     - 1.070
   * - Saturated LLRs
     - 0
     - 0
     - 0
     - 0 to 8.2 %
     - 0.03 to 66 %

A range means that the point after the crossing had no error in 200 TBs.
The crossings at 8 and 16 have errors of about 0.035 dB, and 0.1 dB at
``s = 2`` for ``bg2_r030``.

At ``s = 1`` the block does not decode at all (73 to 100 % BLER at every
point). The LLRs are then a few units, and ``floor(3 min / 4)`` turns a
check message of magnitude 1 into 0, so the weak messages that carry the
decoding near threshold vanish. At ``s = 2`` the loss is up to about
0.1 dB. From 4 to 16 the results agree within their errors at rate 1/2,
0.3 and the combined case, although 16 saturates 2 % of the LLRs at rate
1/2 and 66 % at rate 0.9. Min-sum uses only the smallest magnitudes of a
row, so a clipped strong LLR costs little. At rate 0.9 the larger scales
look better than 4 (2.5 % BLER at 6.7 dB at 8 and 16 against 5.8 % at 4),
which fits the same floor effect. Four of the five rows of the rate-0.9 code
have degree 19, and the minimum of 18 magnitudes is small. This tendency rests on 5 errors a
curve. A scale between 4 and 8 is a safe choice for every case measured,
and 8 may be slightly better for high code rates.

Normalization factor and widths
-------------------------------

The factor of the bit-true decoder is fixed by the specification at
``floor(3 min / 4)``, a shift and an add with no multiplier. The run varies
the factor only in the float decoder, on the first 200 TBs of every point of
``bg1_r050`` and ``bg2_r030``.

.. list-table:: Float decoder, Es/N0 (dB) at 1 % TB error rate by factor
   :header-rows: 1
   :widths: 28 24 24 24

   * - Case
     - 0.625
     - 0.75
     - 0.875
   * - ``bg1_r050``
     - 1.85 to 1.95
     - 1.802
     - above 1.95 (1.5 % BLER there)
   * - ``bg2_r030``
     - -0.7 to -0.6
     - -0.660
     - above -0.5 (2.5 % BLER there)

0.75 is the best of the three at rate 1/2, and 0.625 is about as good at
rate 0.3. 0.875 costs more than 0.15 dB at both. With 8 iterations the
optimum therefore lies near 0.75 or a little below, which is what
``floor(3 min / 4)`` gives.

The widths were not varied, because the model implements the
specification's arithmetic. What the run and the arithmetic show about
them:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Width
     - Effect
   * - 8-bit LLRs, ±127
     - At scale 4 no LLR saturates at the 1 % points, and the quantization
       step is a quarter of an exact-LLR unit. The sweep above shows the
       range is wide enough for scales up to 16.
   * - 12-bit accumulators
     - Exact. A descriptor with E > 16 Ncb' is refused, so no index sums
       more than 16 LLRs, and 16 x 127 = 2,032 fits.
   * - 7-bit check magnitudes
     - ``min(|v|, 127)`` keeps the range of the input LLRs, and the stored
       normalized magnitudes are at most 95.
   * - 10-bit APP, ±511
     - Four times the LLR range, room for a channel LLR and four strong
       messages. It saturates only on bits that are already reliable.

The measured gap covers all of these together with the factor's rounding.
No single width was isolated.

Not covered
-----------

Only QPSK over AWGN, one layer, one CB a TB and full-buffer rate matching
are run, with 8 iterations and early termination on. The gap with early
termination off, other iteration limits, higher modulations with their
demapper, fading channels, limited buffers, multi-CB TBs and other HARQ
sequences (rv 3, three transmissions, combining with repetition) are not
measured. In the combined case both transmissions have the same Es/N0.
The bit-true path is the model, not the RTL. The top-level testbench checks
that the RTL equals the model. The demapper is ideal apart from its scale
and rounding, with the true noise variance. The sweeps use 200 TBs a point,
so they show tendencies of a few hundredths of a dB only roughly, and the
``nrLDPCDecode`` cross-check uses one point a case. The widths are not
varied one by one.
