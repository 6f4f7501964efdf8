Decoder BLER
============

We measure the block error rate of the bit-true decoding chain against a
floating-point CRC-aided list-8 SC decoder, to check that the Fast-SSCL
rules of the specification ("Decoder") and the 8-bit LLR and 12-bit metric
widths cost less than 0.25 dB at 1 % BLER.

Set-up
------

Every frame carries a random payload of ``A = K - 24`` bits with the
CRC24C of TS 38.212 section 7.3.2 and its RNTI mask (py3gpp
``nrCRCEncode``). It is polar encoded with the input interleaver and rate
matched. For ``E >= N`` we use py3gpp (``polar_precode_interleave``,
``nrPolarEncode``, ``nrRateMatchPolar``). py3gpp's encoder always builds
``N = 2^nmax`` without the frozen positions that puncturing adds, so the
punctured cases use the encoder of ``test_model.py``, which is written from
TS 38.212 sections 5.3.1 and 5.4.1 and checked against py3gpp where both
apply. The bits are scrambled with py3gpp ``nrPRBS``, sent as QPSK over
AWGN, demapped and descrambled. One RNTI serves a chunk of 250 frames,
because ``nrPRBS`` is slow; scrambling has no effect on the BLER.

The two decoders see the same noise:

* The reference takes the exact LLRs ``2 sqrt(2) y / N0``, recovers them in
  floating point and decodes with ``float_scl.py``: list 8, exact ``f`` and
  metric ``ln(1 + exp(-(1 - 2u) a))``. The first path in metric order whose
  CRC and RNTI check passes is its answer. py3gpp's ``nrPolarDecode`` is a
  plain SC decoder that ignores the list size, so it cannot be the list-8
  reference.
* The model takes 6-bit LLRs ``clip(round(8 sqrt(2) y), -31, 31)``, so a
  noiseless symbol gives 8. These go through the model's rate recovery,
  ``kpd::fsscl_decode`` and ``kpd::crc_check`` (``fdci`` command of the
  model's command-line front end). The plain list decoder
  (``kpd::scl_decode``) is run on the same LLRs for comparison.

A frame is in error unless the decoder returns exactly the sent payload. The
1 % point is interpolated linearly in log BLER between the two grid points
around it.

Results
-------

Run with ``make bler`` (4,000 frames a point, 6 points a curve, 72,000
frames in all). It took 1,371 s with 8 workers on a machine that other jobs
loaded to about four times its core count. An earlier pilot run at lighter
load decoded about 80 frames a second, which puts a full run near 15
minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 16 20 20 22

   * - Case
     - Float list-8
     - Fast-SSCL model
     - Gap
     - Plain list model
   * - K = 36, E = 216 (N = 256, punctured)
     - -3.787 dB
     - -3.711 dB
     - 0.076 dB
     - -3.703 dB
   * - K = 76, E = 432 (N = 512, punctured)
     - -3.512 dB
     - -3.496 dB
     - 0.015 dB
     - -3.467 dB
   * - K = 164, E = 864 (N = 512, repeated)
     - -2.897 dB
     - -2.873 dB
     - 0.024 dB
     - above -2.75 dB

The figures are Es/N0 at 1 % BLER. Every gap is within the 0.25 dB target,
so the specification keeps 8-bit LLRs and 12-bit metrics. Near the 1 %
point a curve has 24 to 96 errors in 4,000 frames, so each crossing is good
to roughly 0.1 dB and the small gaps should be read as "well under
0.25 dB" rather than as exact values. The plain list model is a little worse
than Fast-SSCL at K = 164, where its 1 % point falls outside the grid
(1.20 % at -2.75 dB).

The full per-point table is in ``build/bler/bler.log`` after a run.

``make bler-short`` is a smoke run of under a minute: K = 36 only, 400
frames at four points from -5.5 to -4.0 dB, compared at 10 % BLER. It gave
-4.826 dB for the reference and -4.830 dB for the model (1,600 frames,
7 s). It catches a broken chain, not a small loss.

Not covered
-----------

Only the three cases above are measured, so no shortened code is in the
run, and AL 1 and AL 16 are not. The LLRs enter the model at rate recovery,
so its gather and descrambling are not part of the run.
