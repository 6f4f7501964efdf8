Kenton-PDCCH test plan
======================

Every unit of Kenton-PDCCH has its own testbench, which drives the unit's
ports and checks them against a bit-true reference (the C++ model, a Python
model of the unit or py3gpp), with the unit's bound checker from ``dv/sva``
watching its interfaces. The top-level harness then runs whole slots through
``kpd_top`` from JSON scenarios in ``dv/tests/cases`` and compares every DCI
on the result port with the model. Behaviour is defined in
``specification.rst`` and the ports and registers in ``interface.rst``.

Tests are named by bench and test, for example ``llrbuf/framing`` is the
test ``framing`` of the LLR buffer bench and ``top/main_path`` the top-level
scenario ``main_path.json``. Cases that no test reaches yet are named as
such in the tables.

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
     - ``plan/css_at_limit``, ``plan/css_over_limit``, ``plan/uss_120_rollback``, ``plan/ca_four_cells``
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
     - ``plan/context_exhaustion``, ``sched/zero_cancel``, ``top/cancelled_window``
     - ``plan_commit_cancel``, ``plan_context_release``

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
     - ``llrbuf/cancel_before``, ``llrbuf/cancel_during``, ``llrbuf/cancel_after``, ``llrbuf/cancel_partial_own``, ``llrbuf/cancel_partial_other``, ``top/cancelled_window``
     - ``llrbuf_cancel``
   * - Cancelled windows never hold a later window, a publish or the input
     - ``llrbuf/cancel_behind_head``, ``llrbuf/two_windows_cancelled``, ``llrbuf/cancel_queue_reuse``, ``llrbuf/cancel_meets_beat``
     - ``llrbuf_cancel``
   * - Reads while later symbols are written, unwritten rows
     - ``llrbuf/read_during_write``
     - ``llrbuf_read_refused``, ``llrbuf_row_unwritten``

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
   * - Descriptor writes over reads, jobs without a buffer
     - ``sched/write_priority``, ``sched/random_mix``. Not yet tested: snapshot writes during every snapshot read of a job
     - ``sched_job_without_buffer``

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
     - the same bench with ``DECODERS=2``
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
     - ``crc/size_a1``, ``crc/size_a11``, ``crc/size_a12``, ``crc/size_a40``, ``crc/size_a140``, ``crc/two_rntis``, ``crc/padding_nonzero``, ``crc/rnti_type_miss``, ``crc/crc_error``
     - ``crc_result_posted``, ``crc_rnti_c``, ``crc_rnti_si``
   * - Margin
     - ``crc/margin_sign``
     -
   * - Result queue full and port backpressure
     - ``crc/backpressure``, ``top/backpressure``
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
     - ``perf-decoder``, ``perf-occasion``, ``perf-plan``, ``perf-occupancy`` (one and four windows per cell and slot)
     -
