kpd_ceq test plan
=================

The channel estimator is checked at three levels. Each unit has a bench of
its own with a reference written from the specification, and a bound
checker. The top-level testbench drives ``kpd_ceq_top`` from a stimulus file,
records everything that crosses its ports with the cycle, and compares every
LLR beat, register read and counter with the bit-exact model
(``dv/ceq/model/ceq_model.py``), which is written from the specification
alone. The chain test connects ``kpd_ceq_top`` to ``kpd_top`` and checks that
the engine finds the transmitted DCIs. Expected values always come from the
models, from py3gpp or from the transmitted data, never from the RTL.

The REs of the top-level scenarios come from a transmitter model: random QPSK,
the PDCCH DMRS from py3gpp's ``nrPRBS``, a per-antenna channel (AWGN, and a
static multipath response per antenna) and a per-bundle or per-block
precoder phase. Every scenario runs under Verilator (``make test-ceq-top``)
and under the simulator (``make test-ceq-top-sim``).

Some scenarios time APB writes against the first beat of a symbol that is
taken right after its cell's ``tlast`` beat. Each such write must complete at
its stated offset from that beat, and a write placed after the beat must also
complete while the beat waits for the noise update (``s_axis_re_tready`` low
for the beat behind it), or the scenario fails.

Coverage
--------

``make coverage-ceq`` builds every unit bench and the top-level testbench
again with line, branch and cover-point coverage, runs them and merges the
data. Only files under ``rtl/ceq`` count, and the target is 90 % of the lines
and branches. Exclusions are listed in ``dv/ceq/cov/exclusions.txt``, each
with its reason. The cover points are ``cover property`` statements in
``dv/sva/kpd_ceq_cover.sv``, bound into ``kpd_ceq_top``, so only the
top-level testbench can hit them. Every cover point in the tables below must
be hit.

Input and framing
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - Runs, whole-PRB release, unit boundaries for every bundle width and granularity
     - ``ceq_in/*``, top ``bundle_ld``, ``gran_contiguous``, ``gaps_holes``, ``multi_run``, ``formal-ceq``
     - ``ceq_unit_mid_run``, ``ceq_unit_one_prb``
   * - Dropped runs (disabled cell, invalid descriptor, CTRL.ENABLE clear)
     - ``ceq_in/*``, top ``err_dropped``
     - ``ceq_dropped_run``
   * - CTRL.ENABLE cleared while the first beat of a run waits for its cell's noise update (the run is processed, and a COMMIT that follows is copied at once)
     - top ``enable_clear_during_hold``
     -
   * - CTRL.ENABLE set while the first beat of a run waits for its cell's noise update (the run is dropped)
     - top ``enable_set_during_hold``
     -
   * - Framing errors and key changes
     - ``ceq_in/*``, top ``err_group``, ``err_prb``, ``err_run_end``, ``err_key_change``, ``c4_missing_group``
     - ``ceq_framing``
   * - Overlap bitmap and the zero-REG symbol close
     - ``ceq_in/*``, top ``err_overlap``, ``overlap_orders``, ``c2_overlap_order``
     - ``ceq_overlap``, ``ceq_marker_zero_reg``, ``ceq_marker_no_prb``, ``ceq_run_tlast_prb``
   * - DMRS RB index from common RB 0 and from the CORESET's first RB, N_ID and position extremes
     - ``ceq_dmrs/*`` (against py3gpp ``nrPRBS``), top ``coreset0_ref``, ``nid_extremes``
     -
   * - COMMIT at once, at the slot boundary, in the cycle of a first beat and either side of it
     - ``ceq_in/*``, ``ceq_cfg/*``, top ``commit_at_once``, ``commit_align``, ``commit_after_tlast``, ``c5_commit_slot``, ``commit_after_first_beat_antennas``
     - ``ceq_commit_take``, ``ceq_commit_take_open``

Estimation and equalization
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - LS signs, smoothing widths 1 to 7 truncated at unit edges, interpolation
     - ``ceq_est/*``, top ``c1_ls_signs``, ``width``, ``test-ceq-model`` (signs against py3gpp ``nrSymbolDemodulate``)
     - ``ceq_width_1``, ``ceq_width_3``, ``ceq_width_5``, ``ceq_width_7``
   * - One, two and four antennas
     - ``ceq_eq/*``, top ``antennas``
     - ``ceq_antennas_1``, ``ceq_antennas_2``, ``ceq_antennas_4``
   * - Noise tracker, floor, scale division, update wait
     - ``ceq_noise/*``, top ``noise_tracker``, ``err_noise_floor``, ``first_beat_wait``, ``commit_alpha_close_in_flight``
     - ``ceq_noise_floor``, ``ceq_update_wait``
   * - Saturation and its counter
     - ``ceq_eq/*``, top ``err_saturation``
     - ``ceq_saturated``

Output, registers and resets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - Packing into the engine's beats, beats across two PRBs, short beats, tlast
     - ``ceq_pack/*``, every top-level scenario, ``test-ceq-chain``
     - ``ceq_beat_two_prbs``, ``ceq_beat_short``, ``ceq_beat_tlast``
   * - Output backpressure and the credit stall
     - ``ceq_pack/*``, top ``backpressure_random``, ``backpressure_stall``, ``formal-ceq``
     - ``ceq_output_backpressure``, ``ceq_credit_stall``
   * - Register map, access types, counters, interrupt
     - ``ceq_cfg/*``, top ``registers``, ``counter_saturation``, ``status_open``
     - ``ceq_irq``
   * - Reset in mid-traffic, an access and a beat in the first cycle after it
     - top ``reset_mid``, ``reset_first_cycle``
     - ``ceq_reset_mid_run``

Random and performance runs
---------------------------

``make regress-ceq-ci`` runs seeds 1 to 20 of the constrained-random
generator in every ``make test``. Each seed draws cells, antenna counts,
descriptors, run shapes, errors, output backpressure and COMMIT writes.
``make regress-ceq SEEDS=N`` runs more seeds outside CI.

The budgets of the specification are measured by ``make perf-ceq-throughput``
(one beat a cycle with any gap pattern, ``tready``-low cycles by cause and
the noise-update wait), ``make perf-ceq-latency`` (run end to last LLR) and
``make perf-ceq-load`` (four mu = 3 cells symbol by symbol). Each compares
the LLR beats it gets with the model.

The chain test (``make test-ceq-chain``) encodes DCIs with the engine
testbench's encoder, maps them with their DMRS into the CORESETs of a cell
with two antennas and a cell with four, passes them through a multipath
channel with noise at a moderate SNR, and checks that the engine finds every
DCI with the right fields and nothing else.

Gate level
----------

The gate-level targets run the netlist of ``make synth-ceq`` with the PDK's
cell models and the model of the RAM macro. They are release checks and are
not part of ``make test``.

``make gls-ceq`` builds the top-level testbench around the netlist with the
simulator's Verilator-compatible build and runs the ``backpressure_random``
scenario: four cells with four, two, one and four antennas, both precoder
granularities, every smoothing width, two slots, left-out PRBs and random
``tready`` on the LLR stream. Its trace is checked against the model exactly
as in ``make test-ceq-top``, every LLR beat, register read and counter.
Synthesis flattens the hierarchy, so the bound checkers have nothing to bind
to and this build leaves them out. The build starts from random register
values in two states and does not look for unknown values, which is what
``make gls-ceq-sim`` adds: it runs the same testbench and case in the
simulator's own four-state run of the netlist from unknown values, where an
unknown value on a handshake output, an LLR beat or a register read fails the
case. ``make gls-ceq-rtl`` runs the two-state build on the RTL with the same
RAM model, so that the harness is seen to pass before the netlist is blamed.
``GLS_CEQ_CASES`` names other scenarios for all three.

``make gls-ceq-reset`` starts the netlist from unknown values in four states,
without the cells' timing checks, and holds ``rst_n`` low for 16 cycles with
idle inputs. From the third cycle of the reset, ``s_apb_pready``,
``s_apb_pslverr``, ``s_apb_prdata``, ``s_axis_re_tready``,
``m_axis_llr_tvalid``, ``m_axis_llr_tlast`` and ``irq`` must be known in every
cycle, and ``s_axis_re_tready``, ``m_axis_llr_tvalid``, ``s_apb_pready`` and
``irq`` must be low while the reset is held. Right after the release the
testbench reads VERSION, STATUS and every other register whose reset value
the interface gives, a descriptor word at each end of the table and an
unmapped address, which must answer with ``pslverr``. It then idles for 400
cycles, sets CTRL.ENABLE and every IRQ_ENABLE bit and idles 400 more with
``irq`` low, and repeats the reset, the reads and the idle cycles. Every
access must complete without a wait state. ``make gls-ceq-reset-rtl`` runs
the same testbench on the RTL.

Regression
----------

``make regress-ceq-cov SEEDS=500`` runs seeds 1 to 500 on the coverage build
of the top-level testbench. Every LLR beat and register read is compared with
the model as in ``make regress-ceq``, and the coverage of the seeds alone is
merged and reported with the exclusions and cover points of ``make
coverage-ceq``. The target starts from an empty build folder, runs
``CEQ_JOBS`` simulations at once (2 unless set) and is not part of CI. It
also writes how often each random setting was drawn to
``build/ceq_regress_cov/settings.txt``. Besides the settings above, about two
seeds in five end with a COMMIT that completes between two cycles before and
two cycles after the first beat of a run in a new slot. That draw comes from
a random stream of its own, so the earlier steps of every seed are the same
as before it was added.

On the release RTL, ``make regress-ceq-cov SEEDS=500`` passed all 500 seeds.
It measured 98.7 % of the lines (302 of 306), 99.0 % of the branches (412 of
416) and 25 of the 27 cover points, so the target itself ends with a failure.
The random seeds never hit ``ceq_marker_no_prb`` and ``ceq_reset_mid_run``,
which directed scenarios cover (``make coverage-ceq``). Generating the
stimulus and the model's output took about an hour on a shared machine, and
simulating and checking the seeds 325 s on six jobs. An earlier run of the
same seeds found seed 103 failing. Its reduced form became the scenario
``commit_after_first_beat_antennas`` and, with a second fault it showed,
``commit_alpha_close_in_flight``.
