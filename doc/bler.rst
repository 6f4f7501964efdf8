Decoder BLER
============

We measure the block error rate of the bit-true decoding chain against two
floating-point CRC-aided list-8 SC decoders, to check that the Fast-SSCL
rules of the specification ("Decoder") and the 8-bit LLR and 12-bit metric
widths cost less than 0.25 dB at 1 % BLER. The requirement names py3gpp's
floating-point list-8 decoder, but py3gpp's ``nrPolarDecode`` is a plain SC
decoder that ignores the list size. Its own polar test compares against
Sionna's ``PolarSCLDecoder``, so Sionna is the first reference. The second
is the project's own ``float_scl.py``.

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

The decoders see the same noise:

* Both references take the exact LLRs ``2 sqrt(2) y / N0`` and recover
  them in floating point (punctured positions get 0, repeated ones are
  summed).
* The model takes 6-bit LLRs ``clip(round(8 sqrt(2) y), -31, 31)``, so a
  noiseless symbol gives 8. These go through the model's rate recovery,
  ``kpd::fsscl_decode`` and ``kpd::crc_check`` (``fdci`` command of the
  model's command-line front end). The plain list decoder
  (``kpd::scl_decode``) is run on the same LLRs for comparison.

A frame is in error unless the decoder returns exactly the sent payload (a
reference that finds no path passing the CRC counts as an error). The 1 %
point is interpolated linearly in log BLER between the two grid points
around it.

Sionna reference
~~~~~~~~~~~~~~~~

``make bler`` creates a venv in ``build/bler/venv`` and installs
``sionna==2.2.0`` and ``py3gpp==0.6.0`` there with pip. Sionna 2.2.0 runs on
PyTorch, and the install brought PyTorch 2.16 with its CUDA libraries (about
6 GB), which is why it is kept out of the system Python. The run uses the
CPU only, with one torch thread a worker. If the install or the import
fails, ``make bler`` fails.

``sionna_reference.py`` builds ``PolarSCLDecoder`` with list size 8,
``CRC24C``, double precision, the chain's own frozen set for each ``(K,
E)`` and the inverse input interleaver for the CRC check. The decoder is
therefore given exactly the chain's code and rate recovery. What differs is
the CRC: Sionna's CRC24C starts from zero and has no RNTI mask, while the
DCI CRC is computed over 24 leading ones and has its last 16 bits masked.
CRC attachment, interleaving, polar encoding and rate matching are all
linear, so a DCI frame equals the zero-start, unmasked frame of the same
payload plus one constant frame, namely the DCI frame of the all-zero
payload. We flip the LLR signs where that constant frame has a one, let
Sionna decode this equivalent frame, and add the constant block back to its
answer. The decision and the CRC check are the same as for the DCI chain,
because an SC list decoder treats an input translated by a codeword exactly
like the original one, apart from exact ties of path metrics, which
continuous noise does not produce.

``make bler`` checks this set-up before the noisy frames, for each K:

* Eight noiseless frames from the project's encoder (LLR magnitude 20) are
  decoded to exactly the sent CRC-attached block.
* The same frames are rejected when decoded under an RNTI that differs in
  one bit, so the mask is really taken into account.
* For K = 36 and K = 76, Sionna's own downlink encoder
  (``Polar5GEncoder``, ``channel_type="downlink"``) gives exactly the
  project's frames less the constant frame, so Sionna's reading of the
  reliability sequence, input interleaver, sub-block interleaver, puncturing
  and frozen set agrees with the chain. Its downlink encoder refuses
  ``E > 576``, so this comparison is not made for K = 164.

Note that Sionna's decoder is a fast SCL decoder. All-frozen and repetition
nodes are decoded exactly, but a rate-1 node keeps only two alternatives
per path (the hard decision and the one with the least reliable bit
flipped), where an exact list-8 decoder would keep up to eight. It also
clips LLRs to 30 and uses the exact ``f`` and metric ``ln(1 + exp(-x))``.
Like the project reference, it answers with the best path in metric order
that passes the CRC.
The rate-1 shortcut makes it slightly weaker than an exact list-8 decoder.
We also read in its source that its extra freezing for puncturing stops one
position short of TS 38.212 section 5.4.1.1. That does not change the two
frozen sets compared above, and it does not affect the run, which gives
Sionna the chain's frozen set.

Project reference
~~~~~~~~~~~~~~~~~

``float_scl.py`` is a plain CRC-aided list-8 decoder, bit by bit with
exact ``f`` and metric ``ln(1 + exp(-(1 - 2u) a))``. It checks the DCI CRC
with the RNTI itself, and the first path in metric order whose check passes
is its answer.

Results
-------

Run with ``make bler`` (4,000 frames a point, 6 points a curve, 72,000
frames in all, each decoded by both references, the model and the plain
list model). It took 1,653 s with 2 workers on a machine that other jobs
loaded to about twice its core count, and an earlier run with the same seed
gave the same counts in 1,883 s. A run on the release tree with 3 workers
took 1,573 s and gave the same crossings to the third decimal. The noise is seeded, so the project
reference and the model also give the same counts as before the Sionna
reference was added.

.. list-table::
   :header-rows: 1
   :widths: 24 13 13 13 13 12 12

   * - Case
     - Sionna list-8
     - Project list-8
     - Fast-SSCL model
     - Plain list model
     - Gap to Sionna
     - Gap to project
   * - K = 36, E = 216 (N = 256, punctured)
     - -3.725 dB
     - -3.787 dB
     - -3.711 dB
     - -3.703 dB
     - 0.014 dB
     - 0.076 dB
   * - K = 76, E = 432 (N = 512, punctured)
     - -3.500 dB
     - -3.512 dB
     - -3.496 dB
     - -3.467 dB
     - 0.004 dB
     - 0.015 dB
   * - K = 164, E = 864 (N = 512, repeated)
     - -2.861 dB
     - -2.897 dB
     - -2.873 dB
     - above -2.75 dB
     - -0.012 dB
     - 0.024 dB

The figures are Es/N0 at 1 % BLER, and a gap is the model's point less the
reference's. Every gap is within the 0.25 dB target against both
references, so the specification keeps 8-bit LLRs and 12-bit metrics. Near
the 1 % point a curve has 24 to 96 errors in 4,000 frames, so each crossing
is good to roughly 0.1 dB and the small gaps should be read as "well under
0.25 dB" rather than as exact values. Sionna's decoder comes out 0.01 to
0.06 dB behind the project reference in every case, which fits its rate-1
shortcut. The plain list model is a little worse than Fast-SSCL at
K = 164, where its 1 % point falls outside the grid (1.20 % at -2.75 dB).

The full per-point table is in ``build/bler/bler.log`` after a run.

``make bler-short`` is a smoke run of about a minute: K = 36 only, 400
frames at four points from -5.5 to -4.0 dB, compared at 10 % BLER, with
both references. It gave -4.785 dB for Sionna, -4.826 dB for the project
reference and -4.830 dB for the model (1,600 frames, 20 s with 2 workers,
after the venv is installed).
It catches a broken chain, not a small loss.

Not covered
-----------

Only the three cases above are measured, so no shortened code is in the
run, and AL 1 and AL 16 are not. The LLRs enter the model at rate recovery,
so its gather and descrambling are not part of the run. Neither reference
is py3gpp's own decoder, because py3gpp has no list decoder. Sionna's
full 5G decoder (``Polar5GDecoder``) is not used, because it has no DCI CRC
and refuses ``E > 576`` in the downlink.
