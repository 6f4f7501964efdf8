kpd_ceq accuracy
================

We measure what the fixed-point arithmetic of ``kpd_ceq`` costs in decoding
performance. The same received REs of a PDCCH go through two receivers. The
fixed-point chain is the bit-exact model of ``kpd_ceq``, whose six-bit LLRs
feed the engine's bit-true decoder model (Fast-SSCL, list 8, CRC-aided). The
floating-point chain is the same estimator in floating point
(``ceq_float.py``), whose LLRs feed the project's floating-point CRC-aided
list-8 decoder (``float_scl.py``, the second reference of the decoder BLER
run). The two are compared at 1 % BLER, and the specification's design
target for the gap is 0.25 dB ("Budgets", Accuracy). A third receiver
knows the true channel and noise variance. It shows what channel estimation
costs in all and has no target.

``make ceq-accuracy`` runs everything below. It is not part of
``make check``. The log is ``build/ceq_accuracy/accuracy.log`` and the
results, with the per-point tables, are in ``build/ceq_accuracy/results.txt``.
``ACCURACY_FRAMES`` sets the frames per Es/N0 point (2,000 by default) and
``ACCURACY_SEED`` the seed. The run uses four worker processes.

Set-up
------

Every frame carries one DCI of ``K = 76`` (52 payload bits and the CRC with
its RNTI mask) at aggregation level 4, so ``E = 432``. It is encoded and
rate matched as in the decoder BLER run, scrambled with ``nrPRBS`` and
``c_init = N_ID = 1``, and mapped as QPSK to the REGs in frequency order,
then time (TS 38.211, section 7.3.2.5). The CORESET has two symbols and the
12 PRBs of bitmap groups 0 and 1, is not interleaved and has REG bundles of
six, so a bundle is three RBs wide and the DCI fills the CORESET. The DMRS
follows TS 38.211, section 7.4.1.3 with ``N_ID = 1``, the RB index counted
from common RB 0 with the BWP at 0, symbols 0 and 1, and a slot number that
steps through 0 to 19 from frame to frame. The subcarrier spacing is 30 kHz.

The precoder is a phase on the whole transmission, data and DMRS alike, and
the same on every receive antenna:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Granularity
     - Precoder
   * - sameAsREG-bundle
     - A random phase for each REG bundle (three RBs, both symbols), new every
       frame. The estimator sees four units of three PRBs a symbol.
   * - allContiguousRBs
     - One random phase for the CORESET, new every frame. The estimator sees
       one unit of 12 PRBs a symbol.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Channel
     - Definition
   * - AWGN
     - ``h = 1`` on every antenna.
   * - Three-tap
     - Taps at 0, 300 and 700 ns with powers 0, -3 and -6 dB, scaled to a
       total of 1. Each antenna has its own tap phases, drawn once from the
       seed, and the response stays fixed for the run. With seed 1 the
       mean ``|h|^2`` over the CORESET is 1.092, 0.940, 0.906 and 0.898 on
       antennas 0 to 3. The one- and two-antenna runs use the first antennas.

Es/N0 is given per receive antenna. The transmitted REs have unit mean
energy and the noise is complex Gaussian with variance ``N0`` per RE. For
the fixed-point chain the REs are scaled so that a unit-power RE is 4,096 (as
in the chain test), rounded and clipped to 16 bits. No AGC is modelled.

The settings of ``kpd_ceq`` are the same for both chains:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - Smoothing width ``W``
     - 7, the widest, because at the 1 % points the per-antenna Es/N0 is
       between -1 and -7 dB and the estimate is limited by noise.
   * - Tracker shift ``alpha``
     - 2.
   * - NOISE_INIT
     - The true variance, ``round(N0 / 2 x 4096^2)``, and ``N0`` for the
       floating-point tracker.
   * - NOISE_FLOOR
     - 1.
   * - LLR_SCALE
     - 0x0800, chosen below.

Each CORESET symbol is one run and ends with ``tlast``, so the tracker
updates after every symbol and the next symbol uses the new scale. Frames
are processed in chunks of 250, and each chunk starts a fresh cell.

The floating-point chain runs ``ceq_float.run_llrs`` and ``FloatTracker``
on the REs before scaling and rounding, so the measured gap includes the
16-bit input format. Its LLRs are ``2 sqrt(2) Re(z) / sigma2``. The ideal
receiver combines the antennas with the true channel, precoder phase
included, and uses ``2 sqrt(2) Re(z) / N0``. Because it knows the phase, its
BLER does not depend on the granularity, so it is measured once per antenna
count and channel, on sameAsREG-bundle frames.

The fixed-point LLRs are descrambled and given to the engine model's
``fdci`` command (rate recovery, ``kpd::fsscl_decode``, ``kpd::crc_check``
with the RNTI). The floating-point LLRs go to ``float_scl.py`` through the
decoder BLER run's ``reference_decode``, whose answer is the first path in
metric order that passes the CRC. A frame is in error unless the decoder
returns exactly the sent payload.

The noise, payloads and phases are seeded per configuration, Es/N0 point and
chunk, so the two chains, and every LLR_SCALE of the sweep, see the same
frames. Each curve starts with three points 0.25 dB apart around the 1 %
point found in short runs. Where a curve does not cross 1 % inside its
grid, the run adds a point below or above and runs it, for up to three more
rounds. The 1 % point is interpolated linearly in log BLER between the two
points around it, as in the decoder BLER run.

Check against the model
-----------------------

The model of ``kpd_ceq`` (``ceq_model.py``) takes one RE beat at a time and
is too slow for the runs, so the script has its own NumPy version of the
estimator, equalizer and tracker, vectorized over frames. Every run first
feeds both with the same frames and compares them. There are 24 cases, each
antenna count, channel and granularity with LLR_SCALE at its reset value and
at 0x1000, one of them at the 1 % point and the other 12 dB above, where
many LLRs saturate. With 16 frames a case this is 384 frames and 165,888
LLRs, and the cell's NOISE_EST after every symbol. The model gets the RE
beats, registers and descriptor through its own interface, with junk in the
lanes of unused antennas. Any difference fails the run.

LLR_SCALE
---------

The LLR is ``z X / (256 sigma2)``, and ``2 z / sigma2`` is the exact LLR of
the fixed-point quantities, so ``X = 0x0200`` gives the exact LLR and
``X = 0x0800`` four times as much. We ran the fixed-point chain at two
antennas on AWGN for nine values of LLR_SCALE, a factor of ``sqrt(2)``
apart, with both granularities on the same frames, and chose the value with
the least mean Es/N0 at 1 % BLER. The figures are from the same
``make ceq-accuracy`` run as the results below.

.. list-table:: Fixed-point chain, 2 antennas, AWGN, Es/N0 (dB) at 1 % BLER
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - LLR_SCALE
     - sameAsREG-bundle
     - allContiguousRBs
     - Mean
     - LLRs saturated
   * - 0x0200
     - -4.157
     - -4.263
     - -4.210
     - 0
   * - 0x02D4
     - -4.206
     - -4.418
     - -4.312
     - 0
   * - 0x0400
     - -4.236
     - -4.435
     - -4.335
     - below 0.002 %
   * - 0x05A8
     - -4.292
     - -4.455
     - -4.374
     - 0.02 to 0.07 %
   * - 0x0800
     - -4.277
     - -4.500
     - -4.388
     - 0.4 to 1.0 %
   * - 0x0B50
     - -4.279
     - -4.456
     - -4.368
     - 3 to 6 %
   * - 0x1000
     - -4.304
     - -4.428
     - -4.366
     - 12 to 17 %
   * - 0x16A1
     - -4.173
     - -4.388
     - -4.281
     - about 30 %
   * - 0x2000
     - -3.872
     - -4.130
     - -4.001
     - about 45 %

The optimum is flat. Every value from 0x05A8 to 0x1000 lies within 0.03 dB
of the best, and 0x0800 is 0.05 dB better than 0x0400. The frames are
shared, so these differences are smaller than the crossings' own error of
about 0.1 dB, but they should still be read as a tendency.
Below 0x0400 the LLRs are too coarse. Note that the equalizer rounds
``z / 2^e`` to ``t`` before it multiplies by ``M / 2^15``, which lies
between 1 and 2, so adjacent LLR values can be up to two apart whatever the
scale. A larger LLR_SCALE makes that step small against the LLRs. Above
0x1000 too many saturate, and the decoder loses the reliability of the
strong ones.

We made 0x0800, the least mean of the sweep, the reset value of LLR_SCALE
(``KPD_CEQ_LLR_SCALE_RESET`` in the RTL, ``LLR_SCALE_RESET`` in the model).
Any value of the flat range would serve as well. All the runs below program
0x0800. The run reported here was made while the reset value was still
0x0400, so its check against the model used 0x0400 and 0x1000.

Results
-------

The figures below were measured by ``make ceq-accuracy`` with 2,000 frames
a point and seed 1. The run took 2,901 s with four workers on a machine that
other jobs loaded to two or three times its core count. It decoded 78,000
frames through both chains (three or four points a curve), 40,000 through
the ideal receiver and 14,000 for the LLR_SCALE sweep, each of those at all
nine values.

.. list-table:: Es/N0 per receive antenna (dB) at 1 % BLER, LLR_SCALE 0x0800
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Antennas, channel, granularity
     - Ideal
     - Float chain
     - Fixed chain
     - Fixed - float
     - Fixed - ideal
     - Target met
   * - 1, AWGN, sameAsREG-bundle
     - -3.479
     - -1.913
     - -1.899
     - 0.014
     - 1.580
     - yes
   * - 1, AWGN, allContiguousRBs
     - -3.479
     - -2.095
     - -2.152
     - -0.057
     - 1.327
     - yes
   * - 1, three-tap, sameAsREG-bundle
     - -3.512
     - -1.205
     - -1.109
     - 0.097
     - 2.404
     - yes
   * - 1, three-tap, allContiguousRBs
     - -3.512
     - -1.708
     - -1.697
     - 0.011
     - 1.816
     - yes
   * - 2, AWGN, sameAsREG-bundle
     - -6.435
     - -4.317
     - -4.277
     - 0.040
     - 2.158
     - yes
   * - 2, AWGN, allContiguousRBs
     - -6.435
     - -4.482
     - -4.500
     - -0.018
     - 1.935
     - yes
   * - 2, three-tap, sameAsREG-bundle
     - -6.639
     - -3.848
     - -3.831
     - 0.017
     - 2.808
     - yes
   * - 2, three-tap, allContiguousRBs
     - -6.639
     - -4.103
     - -4.020
     - 0.083
     - 2.619
     - yes
   * - 4, AWGN, sameAsREG-bundle
     - -9.572
     - -6.446
     - -6.416
     - 0.030
     - 3.155
     - yes
   * - 4, AWGN, allContiguousRBs
     - -9.572
     - -6.743
     - -6.743
     - 0.000
     - 2.829
     - yes
   * - 4, three-tap, sameAsREG-bundle
     - -9.215
     - -5.855
     - -5.843
     - 0.012
     - 3.372
     - yes
   * - 4, three-tap, allContiguousRBs
     - -9.215
     - -6.113
     - -6.098
     - 0.015
     - 3.117
     - yes

Every fixed-to-float gap is within the 0.25 dB target, and the largest is
0.097 dB. Near the 1 % point a curve has about 20 errors in 2,000 frames, so
a single crossing is good to roughly 0.1 dB. The two chains decode the same
frames, which makes their gap more precise than that, but gaps of a few
hundredths, and the two negative ones, are within the noise. Saturated LLRs
were 0.2 to 2.2 % of the fixed-point LLRs at the measured points, and
clipped input samples at most 2.4 per million in the two chains. The
four-antenna ideal points had up to 6 clipped samples in 10,000, which only
the fixed-point chain would see.

The ideal receiver at one antenna on AWGN (-3.479 dB) agrees with the
project reference of the decoder BLER run for the same code (-3.512 dB,
``make bler``), and each doubling of the antennas gains 2.6 to 3.1 dB.

The loss of the estimated chains against the ideal receiver is large,
1.3 to 3.4 dB, and it is the same in floating point. At the 1 % points the
per-antenna Es/N0 is between -1 and -7 dB, so even a seven-RE average of the
DMRS leaves an estimate with an SNR of only a few dB. Each doubling of the
antennas lowers the per-antenna Es/N0 at 1 % by 2.0 to 2.7 dB, and the loss
grows with it. allContiguousRBs gains 0.2 to 0.6 dB over sameAsREG-bundle,
because a unit of 12 PRBs has fewer truncated windows at its edges than
four units of three. On the three-tap channel the estimated chains lose up
to 0.8 dB more than on AWGN, while the ideal receiver does not. We expect
most of that to come from smoothing a response that changes within the
window, but the run does not separate it from other causes.

Not covered
-----------

Only one DCI size and aggregation level are run, in one non-interleaved
CORESET without bitmap holes, and only ``W = 7`` and ``alpha = 2``. The
three-tap channel is one static realization, and there is no Doppler, no
frequency offset and no timing error. The tracker starts from the true
variance, so its warm-up from a wrong NOISE_INIT is not measured, and no
AGC sets the input level. The fixed-point chain is the model of
``kpd_ceq``, not the RTL, whose equality with the model the top-level
testbench checks. The two decoders differ as well, so the gap includes the
engine decoder's own loss against ``float_scl.py``, which the decoder BLER
run puts at 0.015 dB for this code. Sionna's decoder is not used here.
