Kenton-PDCCH test plan
======================

Every unit of Kenton-PDCCH has its own testbench, which drives the unit's
ports and checks them against a bit-true reference (the C++ model, a Python
model of the unit or py3gpp), with the unit's bound checker from ``dv/sva``
watching its interfaces. The top-level harness then runs whole slots through
``kpd_top`` from JSON scenarios in ``dv/tests/cases`` and compares every DCI
on the result port with the model, with the checkers of ``kpd_top`` and
``kpd_cfg`` bound. Behaviour is defined in
``specification.rst`` and the ports and registers in ``interface.rst``.

Tests are named by bench and test, for example ``llrbuf/framing`` is the
test ``framing`` of the LLR buffer bench and ``top/main_path`` the top-level
scenario ``main_path.json``. Cases that no test reaches yet are named as
such in the tables. A name such as ``formal/plan`` is a proof of
``make formal``, described with its properties, sizes and planted faults in
``formal.rst``.

Coverage
--------

``make coverage`` builds every unit bench and the top-level harness again
with Verilator's ``--coverage-line`` and ``--coverage-user``, runs them, and
merges the data of every run with ``verilator_coverage``. Only files under
``rtl/`` count. Verilator 5.052 gives two kinds of code points:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - Point
   * - line
     - One point per block of statements (``v_line``). Every statement of
       the block counts as executed when the point is hit.
   * - branch
     - One point per arm of every ``if`` and ``case`` (``v_branch``),
       including the implicit ``else`` of an ``if`` without one.

Points are counted by source location, so a point is hit when any instance
in any run reaches it. Expression, toggle and FSM coverage are not measured.
The targets are 90 % of the line points and 90 % of the branch points of
the whole RTL, and every cover point in the tables below must be hit at
least once.

A point may be excluded only when the design cannot reach it, such as the
default arm of a fully decoded ``case``. Each exclusion in
``dv/coverage_exclusions.txt`` gives its file, its line range or a pattern
of the source line, and the reason. An exclusion that matches no point, or
whose point is hit, fails the run. The cover points are ``cover property``
statements in ``dv/sva/kpd_cover.sv``, bound into the units, so the unit
benches and the top-level harness both count them.

The report (``build/coverage/report.txt``) gives the figures per unit and
per file, and ``build/coverage/uncovered.txt`` lists every point not hit.

Configuration and registers
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - Register map, reset values, access types and masks
     - ``cfg/reset_values``, ``cfg/rw_masks``, ``cfg/ro_unmapped``, ``cfg/w1c_w1s``, ``cfg/m_max_range``, ``cfg/header_*``
     - ``cfg_apb_error``
   * - Shadow and active banks, strobes, wait states
     - ``cfg/shadow_active_rw``, ``cfg/ram_strobes``, ``cfg/plan_reads_during_copy``
     - ``cfg_apb_wait_shadow``, ``cfg_apb_wait_active``
   * - COMMIT copy at the tick, commit and tick in one cycle
     - ``cfg/copy_at_tick``, ``cfg/commit_race``
     -
   * - A cell ticks again while the COMMIT copy of its taken tick still runs, alone or behind the copies of three other cells
     - ``top/commit_copy_second_tick``, ``top/commit_copy_second_tick_four``
     -
   * - Ticks, disabled cells, grouped ticks, TICK_OVERRUN
     - ``cfg/disabled_cells``, ``cfg/grouped_ticks``, ``cfg/tick_overrun``
     - ``cfg_grouped_ticks``, ``cfg_tick_overrun``, ``cfg_plan_req_stalled``
   * - IRQ_STATUS, IRQ_ENABLE and ERR_COUNT, clear and event in one cycle
     - ``cfg/counters``, ``cfg/event_clear_same_cycle``
     - ``cfg_irq``
   * - Reset in mid access, DP_RESET
     - ``cfg/reset_mid_access``, ``top/dp_reset_mid``
     - ``cfg_dp_reset_set``

Planning
--------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - Monitored sets, occasions, windows and snapshots
     - ``plan/main_path``, ``plan/three_coresets``, ``plan/al16_one_symbol``, ``plan/random_*``, ``top/main_path``
     - ``plan_window_three_symbols``, ``plan_window_stalled``
   * - Candidate mapping, hashing and N_CCE not a multiple of L
     - ``plan/nce_odd``, ``plan/interleaved``, ``top/interleaved``
     - ``plan_k_gt_e``
   * - Merging of equal decodes, C and special lists
     - ``plan/merge_same_k``
     - ``plan_commit_both_lists``
   * - Limits, rollback and the drop causes
     - ``plan/css_at_limit``, ``plan/css_over_limit``, ``plan/uss_120_rollback``, ``plan/ca_four_cells``, ``formal/plan``
     - ``plan_css_over_limit``, ``plan_overbook_pcell``, ``plan_overbook_scell``
   * - Size budget and CORESET geometry
     - ``plan/geometry``
     - ``plan_size_budget``, ``plan_cfg_geometry``
   * - QCL-TypeD rule, per cell and per band group
     - ``plan/qcl_typed``, ``plan/qcl_band_group``
     -
   * - Crossing occasions, fifth window, context exhaustion
     - ``plan/crossing_occasion``, ``plan/context_exhaustion``, ``plan/burst_requests``
     - ``plan_occasion_crossing``, ``plan_occasion_overflow``
   * - Cancelled context (no decodes) and release
     - ``plan/context_exhaustion``, ``sched/zero_cancel``, ``top/cancelled_window``, ``top/two_windows_cancelled``
     - ``plan_commit_cancel``, ``plan_context_release``
   * - Context choice when a cancelled context is freed, reuse while its window is still queued
     - ``top/cancel_tick_before_release``, ``top/cancel_reuse_context``
     -

A context freed by a cancel may be taken only by a plan request taken after
the release. ``top/cancel_tick_before_release`` ticks the cell's next slot
while the first slot is still in pass 1, so the second slot's windows must
take other contexts. ``top/cancel_reuse_context`` ticks each slot after the
previous slot's cancels, while the cancelled windows still wait behind an
open window in the cell's window queue, and goes on until a slot finds eight
entries in that queue. Its later slots must publish and take their input
behind the cancelled entries.

LLR buffers
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - REG assembly, short beats, interleaved cells
     - ``llrbuf/reg_assembly``, ``llrbuf/short_beats``, ``llrbuf/interleaved_cells``
     -
   * - Broken REG continuity
     - ``llrbuf/framing``
     - ``llrbuf_input_framing``
   * - Early close and unplanned beats
     - ``llrbuf/early_close``, ``llrbuf/unplanned``, ``top/slot_omitted_repeated``
     - ``llrbuf_input_short``, ``llrbuf_input_unplanned``, ``llrbuf_window_closed``
   * - Hold during pass 1 and wait for a buffer
     - ``llrbuf/hold``, ``llrbuf/buffer_wait``, ``llrbuf/four_cells_aligned``
     - ``llrbuf_input_held``
   * - Cancel before, during and after input
     - ``llrbuf/cancel_before``, ``llrbuf/cancel_during``, ``llrbuf/cancel_after``, ``llrbuf/cancel_partial_own``, ``llrbuf/cancel_partial_other``, ``top/cancelled_window``, ``top/two_windows_cancelled``
     - ``llrbuf_cancel``
   * - Cancelled windows never hold a later window, a publish or the input
     - ``llrbuf/cancel_behind_head``, ``llrbuf/two_windows_cancelled``, ``llrbuf/cancel_queue_reuse``, ``llrbuf/cancel_meets_beat``
     - ``llrbuf_cancel``
   * - Cancel in the same cycle as a publish or as a window's first beat
     - ``llrbuf/cancel_meets_publish``, ``top/cancel_meets_beat``
     -
   * - Late beats of a cancelled window that arrive after the next slot has cancelled its window of the same symbols, and late beats of a closed window of the cell's last slot
     - ``top/late_beats_cancelled_window``, ``top/late_beat_last_slot``
     -
   * - Reads while later symbols are written, unwritten rows
     - ``llrbuf/read_during_write``
     - ``llrbuf_read_refused``, ``llrbuf_row_unwritten``

``top/two_windows_cancelled`` cancels two windows of one slot, one whose
candidates all have K > E and one whose only aggregation level exceeds
N_CCE. Its four slots place the cancel before the input of both windows,
during the first and before the second, after the first and during the
second, and after both. The harness sorts every slot with two cancelled
windows into these kinds (both before, across, both after) and fails unless
each kind occurs.

The reference takes a window as cancelled from the cycle its cancel pulse
reaches ``kpd_llrbuf``, one cycle after the commit with no decodes. A beat
taken in that cycle finds the window cancelled, and a beat taken a cycle
earlier finds it open. Where a cancel meets the input depends
on the planner's internal timing, so ``top/cancel_meets_beat`` sweeps it. It
runs one slot 26 times, starting the beats one cycle later each time, first
with the cancelled window's input and then without it. The first beat of the
cancelled window, and then the first beat of the cell's next window, land
from 6 cycles before to 7 cycles after the cancel pulse. The harness reports
the offsets reached and fails unless both kinds of beat meet the cancel pulse
in its own cycle. A cancel cannot meet a publish at the top level, because the
planner commits at the end of pass 2 and publishes its next window only after
the reads of another pass 1. The nearest publish to a cancel in
``top/cancel_meets_beat`` is 379 cycles away, as ``make test-top`` prints it.
``llrbuf/cancel_meets_publish`` therefore drives a publish and a
cancel into the same cycle, with the cancelled window at the head of the
queue, behind an open window, and in another cell.

Scheduling
----------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - Issue order, C list first, readiness by last symbol
     - ``sched/issue_order``, ``sched/ready_by_symbol``
     - ``sched_job_special_class``, ``sched_last_of_context``
   * - Verdicts, release and zero-count cancel
     - ``sched/verdict_release``, ``sched/zero_cancel``, ``sched/two_zero_commits``
     - ``sched_release``, ``sched_cancel``
   * - CRC queue full and job backpressure
     - ``sched/crcq_backpressure``, ``top/backpressure``
     - ``sched_crc_queue_full``, ``sched_job_stalled``
   * - Descriptor and snapshot writes over reads, jobs without a buffer
     - ``sched/write_priority``, ``sched/random_mix``, ``sched/snapshot_write_during_read``
     - ``sched_job_without_buffer``

``sched/snapshot_write_during_read`` first measures the cycles from a
commit to its job with no write. It then runs one job per offset and writes
one snapshot word on that cycle after the commit, for every offset up to two
cycles past the job. The word is one of the six the job reads (words 1 and 2
and the four words of its CORESET), in another context, or one of three words
of the job's own context that it does not read. Every job must carry the
geometry of its own snapshot, and the other context must hold every word
written to it. A write that meets a snapshot read delays the job by one
cycle, which shows that the read was hit. Six offsets do so in ``make
test-sched``, as many as the words read, and the test fails if no offset does.

Gather and descrambling
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - Non-interleaved mapping at every AL
     - ``gather/noninterleaved_every_al``, ``gather/throughput_al1``, ``gather/throughput_al16``
     - ``gather_al1``, ``gather_al2``, ``gather_al4``, ``gather_al8``, ``gather_al16``
   * - Interleaved mapping, bundle sizes 2, 3 and 6
     - ``gather/interleaved_bundle_2``, ``gather/interleaved_bundle_3``, ``gather/interleaved_bundle_6``
     - ``gather_interleaved``
   * - RB offset and scattered bitmap
     - ``gather/offset_and_scattered_bitmap``, ``top/coreset0_si``
     -
   * - Descrambling with and without the C-RNTI
     - ``gather/scrambling_with_and_without_rnti``
     - ``gather_scrambled_rnti``
   * - Unwritten rows, buffer release, output backpressure
     - ``gather/rows_not_written``, ``gather/no_buffer_and_release``, ``gather/random_mix_heavy_backpressure``
     - ``gather_row_unwritten``, ``gather_buffer_release``, ``gather_output_stalled``

Rate recovery
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - Repetition, puncturing and shortening with their frozen sets
     - ``rr/repetition_and_k164_al16``, ``rr/puncture_threshold_7_16``, ``rr/every_k_every_al``, ``top/shortening``
     - ``rr_repetition``, ``rr_puncturing``, ``rr_shortening``
   * - Code lengths 128 to 512 (``K >= 36`` and ``E >= 108`` rule out shorter codes)
     - ``rr/k36_al1``, ``rr/every_k_every_al``
     - ``rr_n128``, ``rr_n512``
   * - Output backpressure
     - ``rr/every_k_every_al_heavy_backpressure``
     - ``rr_output_stalled``

Decoder
-------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - List-8 decoding, every path against the model
     - ``scl/py3gpp_noiseless``, ``scl/model_noiseless``, ``scl/model_noisy_n*``, ``scl/model_rate_recovered``, ``scl/model_llr_extremes``
     - ``scl_paths_done``
   * - Dispatcher order with two decoders
     - the same bench with ``DECODERS=2``, ``formal/scl``
     -
   * - Input gaps, output backpressure, reset in mid decode
     - ``scl/model_backpressure``, ``scl/reset_mid_decode``
     - ``scl_input_stalled``, ``scl_output_stalled``
   * - Latency at N = 512, K = 164
     - ``scl/model_latency_run``, ``top/k164_al16``
     -

CRC check and results
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - CRC, RNTI match, size selection and payload
     - ``crc/size_a1``, ``crc/size_a11``, ``crc/size_a12``, ``crc/size_a40``, ``crc/size_a140``, ``crc/two_rntis``, ``crc/padding_nonzero``, ``crc/rnti_type_miss``, ``crc/crc_error``, ``formal/crc``
     - ``crc_result_posted``, ``crc_rnti_c``, ``crc_rnti_si``
   * - Margin
     - ``crc/margin_sign``
     -
   * - Result queue full and port backpressure
     - ``crc/backpressure``, ``top/backpressure``, ``formal/crc``
     - ``crc_queue_full``, ``crc_result_stalled``
   * - DP_RESET with a beat set half sent
     - ``crc/dp_reset``, ``top/dp_reset_mid``
     - ``crc_dp_reset_mid_result``
   * - Check time per decode
     - ``crc/decode_budget``
     -
   * - Every code length K from 36 to 164 (every entry of the CRC preset table)
     - ``crc/k_sweep_low``, ``crc/k_sweep_high``
     -

Whole block
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Tests
     - Cover points
   * - Slots end to end against the model
     - ``top/main_path``, ``top/k36_al1``, ``top/k164_al16``, ``top/interleaved``, ``top/shortening``, ``top/noisy``, ``top/random_config``, ``top/random_config_b``
     -
   * - Resets in mid slot
     - ``top/rst_mid``, ``top/dp_reset_mid``
     -
   * - Deadlock-free input with four aligned cells
     - ``top/four_cells_aligned``, ``top/four_windows_one_cell``
     -
   * - Consecutive slots with four windows, stalled results over a BWP switch
     - ``top/four_windows_consecutive``, ``top/stall_bwp_switch``
     -
   * - Band-group QCL-TypeD at the top level
     - ``top/qcl_band_group``
     -
   * - Occupancy and latency targets
     - ``perf-decoder``, ``perf-occasion``, ``perf-occupancy`` (one and four windows per cell and slot)
     -
   * - Plan time of four simultaneous ticks, each cell with a COMMIT pending
     - ``perf-plan`` runs two cases. In ``plan`` four mu = 3 cells have three CORESETs and ten sets on single symbols. In ``plan_worst`` the cells are at mu 0, 1, 2 and 2, and each has three interleaved CORESETs of one 6-RB group and one, two and three symbols and ten sets of periodicity 1 with all 14 symbols, every size and RNTI type and eight candidates at every AL. The 40 sets have 510 occasions inside the slot, of which the 16 windows keep 280, and with M_MAX at 63 no set is dropped. Cell 3 sends only the beats of its last window, offered from the tick on.
     -
   * - Random legal configurations, DCIs, timing, commits and resets
     - ``regress-ci`` (fixed seeds), ``make regress`` (any number of seeds), see below. Seeds that once failed: ``top/regress_49``, ``top/regress_81``, ``top/regress_125``, ``top/regress_313``, ``top/regress_341``, ``top/regress_371``, ``top/regress_422``, ``top/regress_572``, ``top/regress_579``, ``top/regress_791``, ``top/regress_835``, ``top/regress_861``
     -

Constrained-random regression
-----------------------------

The regression runs random but legal scenarios through the top-level
harness, one scenario per seed. ``dv/scripts/gen_regress.py`` draws the
scenario, ``gen_case.py`` turns it into a case file exactly as for the
scenarios in ``dv/tests/cases``, and the harness checks every window,
snapshot word, commit, job, gathered beat, channel beat, path, verdict and
result against the model. The same seed always gives the same scenario and
the same stimulus.

.. list-table:: What the generator draws
   :header-rows: 1
   :widths: 24 76

   * - Area
     - Drawn at random
   * - Cells
     - One to four of the four cell indices, physical cell IDs, the primary
       cell (or none), band groups (mostly 0 and 1, so groups are shared),
       one or two BWPs per cell with mu 0 to 3.
   * - CORESETs
     - One to three per BWP, durations 1 to 3, 1 to 45 groups in a random
       frequency bitmap at a random RB offset inside PRB 274 (some with
       more than 64 CCEs), interleaved with bundle sizes 2, 3 and 6, random
       interleaver size and shift, or not interleaved. QCL-TypeD ids come
       from 0 to 2, so they collide. DMRS scrambling IDs, hash multiplier,
       modulus and seed. A few CORESETs are invalid.
   * - Sets
     - One to ten per BWP, CSS or USS, periodicity 1 to 2,560 slots, offset,
       duration, one to three symbols (some past the CORESET's end),
       0 to 8 candidates per AL (so counts go over the limits and past
       ``N_CCE / L``), size and RNTI-type masks. A few name a missing CORESET.
   * - Sizes and RNTIs
     - One to four sizes of 1 to 140 bits with distinct ``K``, at least one
       special-purpose size unless all four are C-RNTI sizes (SIZE_BUDGET),
       RNTI tables of every type with some invalid entries.
   * - Registers
     - M_MAX up to 63, C_MAX, N_CAP and N_CELLS, so the carrier-aggregation
       limits apply in some seeds.
   * - Slots
     - Two to four slots, each ticking a random subset of the cells with a
       random BWP, frame and slot. Ticks of one slot are skewed by up to 60
       cycles in some slots. The gap from tick to first beat is 0 to 600
       cycles, so beats are often held during pass 1.
   * - DCIs
     - One to six per ticked cell, on random candidates, ALs and sizes of
       the monitored sets, addressed to a matching RNTI or (one in ten) to
       an RNTI the cell does not hold. Some overwrite part of an earlier DCI.
       Four in ten go over AWGN at -4 to 6 dB with an LLR scale of 4 to 20,
       so DCIs are missed and CRC checks fail. The others are noiseless.
   * - Timing
     - LLR beat gaps (``llr_gap`` up to 0.5), short beats, shuffled REGs,
       interleaved cells, gaps between and pauses inside symbols, result
       port stalls (``dci_stall`` up to 0.6) and holds of up to 2,000
       cycles.
   * - Configuration
     - A new BWP table and RNTI list with COMMIT between slots, mostly while
       the previous slot still decodes, followed by a tick that switches
       to the changed BWP in some slots.
   * - Resets
     - In one slot in five, ``CTRL.DP_RESET`` or ``rst_n`` at a random point
       of the input or of the decoding, with an APB access (and the
       waiting beat, if any) required in the first cycle after it.

Besides the model comparison, every seed checks the longest stretch of
``s_axis_llr_tready`` low against the harness bound from the work in
flight (``ready_low_work``, 4,000 cycles plus 1,000 per decode owed when
the stretch began), reads ERR_COUNT and IRQ_STATUS of the causes the model
accounts for (the plan causes and INPUT_SHORT) after every drained slot, and
checks the model's results against the transmitted DCIs at every drain.

The generator decides which transmitted DCIs the model must find with its
own plan of each request, written from the specification: the QCL-TypeD
rule over the band group, windows, crossing and fifth-window drops, and the
limits with rollback. A noiseless DCI whose decode survives must be found,
with the set that the specification reports for a merged decode. Noisy
DCIs, DCIs whose decode was dropped or overwritten, and DCIs of a slot cut
by a reset may be missed, but a found one must match. A DCI addressed to
an RNTI that the cell does not hold has no truth line, so finding it fails
the seed.

Not drawn: lost or broken REGs (INPUT_FRAMING), tick overruns, disabled
cells, ticks naming an invalid BWP, mu above 3, APB errors and a COMMIT in
the tick's cycle. TICK_OVERRUN, INPUT_UNPLANNED and INPUT_FRAMING counts
are not checked in the regression, because the generator does not predict
them.

Running it
~~~~~~~~~~

``make -j3 regress SEEDS=100 SEED0=1`` runs seeds 1 to 100, three at a
time, and prints one PASS or FAIL line per seed (with its run time, cycles
and longest TREADY-low stretch against its bound), the run time per seed
and the count. A failing seed's scenario and harness log are kept in
``build/regress/failed``. The case file of a kept scenario is rebuilt with
``python3 dv/scripts/gen_case.py -o DIR build/regress/failed/regress_N.json``
and runs in the harness with ``--verbose`` for a trace. A seed that failed
becomes a fixed scenario in ``dv/tests/cases`` once its cause is fixed.

``make regress-ci`` runs seeds 1 to 60 (``REGRESS_CI_SEEDS`` in
``dv/tb/regress.mk``) one after the other and is part of ``make test`` and
``make check``. Seventy seeds took 181 s of processor time, so the sixty
take about 155 s, and they include every kind of stimulus in the table
above. ``make -j3 regress-coverage SEEDS=N`` builds the harness
with line, branch and cover-point coverage, runs the seeds and merges their
data with the coverage report of ``make coverage``
(``build/regress/coverage/report.txt``).

Results
~~~~~~~

The first run of ``make -j2 regress SEEDS=500`` (seeds 1 to 500) passed
493 seeds and failed 7. A second run, ``make -j3 regress SEEDS=1000`` with
the first causes fixed, passed 995 of 1,000 seeds and failed 5, all
above seed 500. A seed took 3.5 s on average and 18 s at most, generation
included, on the shared build machine. None of the twelve failures was in
the RTL. Each one passes after its fix and is kept as ``top/regress_N``,
and seeds 501 to 700 passed again with the fixes
(``make -j2 regress SEEDS=200 SEED0=501``).

On the release RTL, which adds the cancelled-window and planner fixes and
the decoder's bounded reads, ``make -j2 regress SEEDS=500`` passed all 500
seeds (4.5 s a seed on average and 44 s at most, on a loaded machine). That
run was cut short by a full disk after 411 seeds, and the 89 seeds that had
not finished were run again and passed.

.. list-table:: Failing seeds
   :header-rows: 1
   :widths: 26 18 56

   * - Seeds
     - At fault
     - Cause and fix
   * - 49
     - model
     - The model's CCE occupancy map had 64 bits, so CCEs 64 and up of a
       large CORESET aliased onto lower ones and the CCE limit was
       under-counted. The map now holds 135 CCEs, as the specification's
       largest CORESET needs.
   * - 81, 125, 313, 341, 371, 422
     - generator
     - Counters were read at a drain while the planner still ran pass 1
       of a cell that had planned no window (such a cell holds up no
       drain). The generator now waits 4,000 cycles, the plan target,
       before the read.
   * - 572, 791, 861
     - generator
     - A reset in one slot also cut short the decodes of the previous
       slot, which had not been drained, but that slot's DCIs were still
       required. They are now marked as cut by the reset.
   * - 835
     - harness
     - An AL16 candidate around a noisy AL8 DCI decoded it again through
       its repetition sums. The truth check accepted only lower-AL
       aliases and now accepts this one too.
   * - 579
     - harness
     - The harness's random beat gap kept back the beat that the check
       after a reset requires in the first cycle. That beat is now
       offered without a gap.

``make -j3 regress-coverage SEEDS=200`` (seeds 1 to 200, all passed) gives
99.3 % of the line points (1,011 of 1,018) and 99.1 % of the branch points
(1,032 of 1,041) of the RTL, with the exclusions of ``make coverage``, and
hits 47 of the 61 cover points. The regression alone does not hit
``cfg_apb_error``, ``cfg_apb_wait_shadow``, ``cfg_apb_wait_active``,
``cfg_tick_overrun``, ``cfg_plan_req_stalled``, ``plan_window_stalled``,
``llrbuf_input_framing``, ``llrbuf_input_short``, ``llrbuf_row_unwritten``,
``sched_crc_queue_full``, ``sched_job_without_buffer``,
``gather_row_unwritten``, ``crc_queue_full`` and
``crc_dp_reset_mid_result``, which the directed tests above name. It also
hit two points that were excluded as unreachable: the default arm of the
CRC ones table and the lower bound ``n = 5`` of the code-length choice. Both
are evaluated on every cycle, and an idle descriptor (K of 0) reaches them,
although no valid decode does. The two exclusions were removed, so they now
count as ordinary points.
