Mutants
=======

Every row of the table below is a deliberate test bug. It changes one line of
the RTL, and it is only ever applied to a throw-away copy of the repository
under ``build/mutants/``. No mutant is reachable from the product through a
define, parameter or switch, and the RTL in ``rtl/`` never carries one. We
use the mutants to show that each unit's own tests notice a wrong line, not
only that they pass on the right one.

Drawing the rows
----------------

There were 30 mutants, drawn once from the lines of the eight units
(``rtl/cfg``, ``rtl/plan``, ``rtl/llrbuf``, ``rtl/sched``, ``rtl/gather``,
``rtl/rr``, ``rtl/scl`` and ``rtl/crc``). Shared code in ``rtl/common``, the
generated tables and the top level are not drawn from. The draw is made by
``dv/scripts/mutants.py``::

   python3 dv/scripts/mutants.py draw --count 30 --seed 20261220

A candidate line holds logic (an assignment, a condition or part of an
expression) and at least one operator of the list below applies to it.
Declarations, parameters, loop headers and simulation-only statements are
left out, and so is arithmetic between constants such as ``W-1``, because
changing it only resizes a vector. The target of an assignment is never
mutated, so ``x <= y`` stays a non-blocking assignment.

Each candidate is classed as control or data. Conditions of ``if`` and
``case`` are control, and an assignment is control when the name of the
signal it drives reads as a state, handshake, counter, pointer or enable
(``state_reg``, ``m_job_ready``, ``wr_ptr``, ``rd_en``). Everything else is
data. Half of the rows are control and half are data, and every unit with
candidates gets at least one row.

The two lists are shuffled by GNU ``shuf`` with ``--random-source`` fed from
a byte stream derived from the seed, so the same seed on the same RTL always
gives the same rows. The seed is kept in every row.

Operators
---------

The fault of a row is the first operator of this fixed list that applies to
the line. The search starts at position ((row number - 1) mod 17) and wraps
around, so the operators are spread over the table. Within the line the
leftmost place where the operator applies is changed.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30

   * - Position
     - Old
     - New
   * - 0
     - ``a == b``
     - ``a != b``
   * - 1
     - ``a != b``
     - ``a == b``
   * - 2
     - ``a < b``
     - ``a <= b``
   * - 3
     - ``a <= b`` (comparison)
     - ``a < b``
   * - 4
     - ``a > b``
     - ``a >= b``
   * - 5
     - ``a >= b``
     - ``a > b``
   * - 6
     - ``a && b``
     - ``a || b``
   * - 7
     - ``a || b``
     - ``a && b``
   * - 8
     - ``a & b``
     - ``a | b``
   * - 9
     - ``a | b``
     - ``a & b``
   * - 10
     - ``a + b``
     - ``a - b``
   * - 11
     - ``a - b``
     - ``a + b``
   * - 12
     - ``~a``
     - ``a``
   * - 13
     - ``!a``
     - ``a``
   * - 14
     - ``1'b1``
     - ``1'b0``
   * - 15
     - ``1'b0``
     - ``1'b1``
   * - 16
     - ``c ? a : b``
     - ``c ? b : a``

Running the mutants
-------------------

``make mutants`` runs every row, and ``make mutants-ci`` runs the rows of the
units named in ``MUTANT_UNITS``. A unit's rows join the CI run in the same
change in which its own tests first pass, without waiting for the top level.

For each row the script copies the repository (tracked and untracked files,
without ``build/``) into ``build/mutants/<id>/``, checks that the old text is
still on the recorded line, replaces that line with the new text and runs the
row's test target in the copy. Each test target is first run on an unmutated
copy, and the rows of a target that fails there are reported as not run
rather than as killed. The outcomes are:

.. list-table::
   :header-rows: 1
   :widths: 15 60 15

   * - Outcome
     - Meaning
     - Counts as
   * - killed
     - The test failed with a ``FAIL`` line, a failed assertion or the
       testbench's own cycle watchdog.
     - passed
   * - survived
     - The test passed with the mutant in place.
     - failed
   * - no build
     - The mutated RTL or the testbench did not compile.
     - failed
   * - timeout
     - The wall-clock limit (30 minutes by default) was reached, by the
       script or by a test runner's own limit.
     - failed
   * - line gone
     - The recorded line no longer holds the old text.
     - failed
   * - unclassified
     - The test failed without any of the lines above.
     - failed
   * - not run
     - The test target fails on the unmutated copy.
     - failed

A build error or a wall-clock time-out is never a kill, because it shows
nothing about the tests. The run ends with a line such as ``29 passed, 1
failed`` and fails on any failed item. Logs are kept next to each copy as
``build/mutants/<id>.log``.

Survivors, waivers and table rules
----------------------------------

A survivor gets a new test that kills it, or it is proved equivalent to the
original RTL with ``eqy`` or ``mcy``. An equivalent row has the status
``equivalent: <proof>``, where the proof names the script and its result.
At most two rows may instead have the status ``waived: <reason>``. Such a
survivor is listed in the run but is not counted as failed, and the run fails
when more than two rows are waived or when a waiver or equivalence gives no
reason.

The table is committed before any mutant is run. A row leaves it only when
its mutant does not build or its line is gone, and a later draw (with a new
seed) only appends rows. M16 left when the window queue of ``kpd_llrbuf``
became one entry per context and its line (the cancelled flags of the old
queue) was removed, and a draw of one row with seed 20261221
(``python3 dv/scripts/mutants.py draw --count 1 --seed 20261221``) added
M31, so the table again holds 30 rows. When a change above a row moves its unchanged text,
the run reports it as ``line gone`` with the new place (``now at line N``),
and only the line number of the row is updated. ``run --record`` writes the outcomes into the status
column and leaves waived and equivalent rows alone.

Table
-----

Rows are appended by the draw. The status of a new row is ``not yet run``.

.. list-table::
   :header-rows: 1
   :widths: 6 18 5 6 7 24 24 8 5 10

   * - Id
     - File
     - Line
     - Unit
     - Kind
     - Old text
     - New text
     - Test
     - Seed
     - Status
   * - M01
     - ``rtl/cfg/kpd_cfg_copy.v``
     - 69
     - cfg
     - control
     - ``assign start_onehot   = start ? ({{(`KPD_CELLS - 1) {1'b0}}, 1'b1} << start_cell) : {`KPD_CELLS{1'b0}};``
     - ``assign start_onehot   = start ? ({{(`KPD_CELLS - 1) {1'b0}}, 1'b0} << start_cell) : {`KPD_CELLS{1'b0}};``
     - test-cfg
     - 20261220
     - killed
   * - M02
     - ``rtl/plan/kpd_plan_hash.v``
     - 173
     - plan
     - data
     - ``div_dividend <= {18'd0, (step_reg == H_AMOD) ? mult_reg : seed_reg};``
     - ``div_dividend <= {18'd0, (step_reg == H_AMOD) ? seed_reg : mult_reg};``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_nce_odd failed)
   * - M03
     - ``rtl/plan/kpd_plan_hash.v``
     - 213
     - plan
     - control
     - ``if (bit_reg == 3'd0) begin``
     - ``if (bit_reg != 3'd0) begin``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_main_path failed)
   * - M04
     - ``rtl/plan/kpd_plan_list.v``
     - 192
     - plan
     - data
     - ``assign rolled = (state_reg == L_ROLL) && !data_wait_reg && (dirty_reg == 64'd0);``
     - ``assign rolled = (state_reg == L_ROLL) || !data_wait_reg && (dirty_reg == 64'd0);``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_main_path failed)
   * - M05
     - ``rtl/plan/kpd_plan_list.v``
     - 312
     - plan
     - control
     - ``if (dec_count_reg == {1'b0, m_limit}) begin``
     - ``if (dec_count_reg == {1'b1, m_limit}) begin``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_uss_120_rollback failed)
   * - M06
     - ``rtl/plan/kpd_plan_list.v``
     - 386
     - plan
     - control
     - ``data_en_reg <= 1'b1;``
     - ``data_en_reg <= 1'b0;``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_merge_then_rollback failed)
   * - M07
     - ``rtl/plan/kpd_plan_load.v``
     - 202
     - plan
     - data
     - ``wire [5:0] set_slot = {1'b0, cell_index, 3'd0} + {3'd0, cell_index, 1'b0} + {2'd0, set_reg};``
     - ``wire [5:0] set_slot = {1'b0, cell_index, 3'd0} - {3'd0, cell_index, 1'b0} + {2'd0, set_reg};``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_qcl_typed failed)
   * - M08
     - ``rtl/plan/kpd_plan_load.v``
     - 247
     - plan
     - control
     - ``crnti_found_reg <= 1'b0;``
     - ``crnti_found_reg <= 1'b1;``
     - test-plan
     - 20261220
     - equivalent: dv/mutants/M08.sby, k-induction shows every output equal from reset, because each load clears the flag before it is read
   * - M09
     - ``rtl/plan/kpd_plan_load.v``
     - 272
     - plan
     - data
     - ``cs_qcl <= {(12 * `KPD_CELLS) {1'b0}};``
     - ``cs_qcl <= {(12 * `KPD_CELLS) {1'b1}};``
     - test-plan
     - 20261220
     - waived: proof attempted but not completed. The QCL table is an output of kpd_plan_load and differs there after reset, so the unit-level miter fails (dv/mutants/M09.sby, task load). Pass 1 reads an entry only for a set with occasions, which needs that CORESET loaded first, but the pass-1 miter (task pass1, abc pdr) did not finish within the time limit
   * - M10
     - ``rtl/plan/kpd_plan_load.v``
     - 391
     - plan
     - control
     - ``if (cs_basic_ok && cs_interleaved && cs_bundle_ok && cs_ilv_code != 2'd3) begin``
     - ``if (cs_basic_ok && cs_interleaved && cs_bundle_ok && cs_ilv_code == 2'd3) begin``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_geometry failed)
   * - M11
     - ``rtl/plan/kpd_plan_pass1.v``
     - 458
     - plan
     - data
     - ``set_occ[(cell_reg*10+index)*14+:14] <= set_occ[(cell_reg*10+index)*14+:14] &``
     - ``set_occ[(cell_reg*10+index)*14+:14] <= set_occ[(cell_reg*10-index)*14+:14] &``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_geometry failed)
   * - M12
     - ``rtl/plan/kpd_plan_pass2.v``
     - 222
     - plan
     - data
     - ``{5'd0, coreset, 1'b0} + 8'd4;``
     - ``{5'd0, coreset, 1'b1} + 8'd4;``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_main_path failed)
   * - M13
     - ``rtl/plan/kpd_plan_pass2.v``
     - 466
     - plan
     - control
     - ``hash_start_reg <= 1'b1;``
     - ``hash_start_reg <= 1'b0;``
     - test-plan
     - 20261220
     - killed by test-plan (test plan_main_path failed)
   * - M14
     - ``rtl/llrbuf/kpd_llrbuf_gearbox.v``
     - 74
     - llrbuf
     - control
     - ``assign start = (beat_re == 4'd0);``
     - ``assign start = (beat_re != 4'd0);``
     - test-llrbuf
     - 20261220
     - killed by test-llrbuf (test reg_assembly failed)
   * - M15
     - ``rtl/llrbuf/kpd_llrbuf_gearbox.v``
     - 112
     - llrbuf
     - control
     - ``(pend_ctx_reg[cancel_cell] == cancel_ctx);``
     - ``(pend_ctx_reg[cancel_cell] != cancel_ctx);``
     - test-llrbuf
     - 20261220
     - killed by test-llrbuf (test cancel_partial_own failed) after a test was added for it
   * - M17
     - ``rtl/sched/kpd_sched.v``
     - 383
     - sched
     - control
     - ``next_valid_reg[ctx] <= 1'b0;``
     - ``next_valid_reg[ctx] <= 1'b1;``
     - test-sched
     - 20261220
     - killed by test-sched (test ready_by_symbol failed)
   * - M18
     - ``rtl/sched/kpd_sched.v``
     - 388
     - sched
     - control
     - ``if (verdict_valid & (verdict_id == ctx[ID_W-1:0])) begin``
     - ``if (verdict_valid & (verdict_id != ctx[ID_W-1:0])) begin``
     - test-sched
     - 20261220
     - killed by test-sched (assertion a_release_answered) after a test was added for it
   * - M19
     - ``rtl/sched/kpd_sched.v``
     - 403
     - sched
     - data
     - ``release_id_reg    <= {ID_W{1'b0}};``
     - ``release_id_reg    <= {ID_W{1'b1}};``
     - test-sched
     - 20261220
     - equivalent: dv/mutants/M19.sby, k-induction shows every output equal from reset, with the release id compared only while ctx_release_valid is asserted
   * - M20
     - ``rtl/gather/kpd_gather.v``
     - 221
     - gather
     - control
     - ``assign beat_fire = beat_avail & (~out_valid_reg | m_ready);``
     - ``assign beat_fire = beat_avail | (~out_valid_reg | m_ready);``
     - test-gather
     - 20261220
     - killed by test-gather (test noninterleaved_every_al failed)
   * - M21
     - ``rtl/gather/kpd_gather_map.v``
     - 91
     - gather
     - data
     - ``job_nbc = {1'b0, job_l} + {job_l, 1'b0};``
     - ``job_nbc = {1'b0, job_l} - {job_l, 1'b0};``
     - test-gather
     - 20261220
     - killed by test-gather (test interleaved_bundle_2 failed)
   * - M22
     - ``rtl/rr/kpd_rr.v``
     - 95
     - rr
     - control
     - ``.start        (in_fire & s_first),``
     - ``.start        (in_fire | s_first),``
     - test-rr
     - 20261220
     - killed by test-rr (test k36_al1 failed)
   * - M23
     - ``rtl/rr/kpd_rr.v``
     - 144
     - rr
     - control
     - ``wr_addr_reg <= s_first ? 5'd0 : beat_count_reg[4:0];``
     - ``wr_addr_reg <= s_first ? beat_count_reg[4:0] : 5'd0;``
     - test-rr
     - 20261220
     - killed by test-rr (test k36_al1 failed)
   * - M24
     - ``rtl/rr/kpd_rr.v``
     - 209
     - rr
     - data
     - ``if ({1'b0, seq_index} >= e_len) src_option = SRC_MAX;``
     - ``if ({1'b1, seq_index} >= e_len) src_option = SRC_MAX;``
     - test-rr
     - 20261220
     - killed by test-rr (test puncture_threshold_7_16 failed)
   * - M25
     - ``rtl/scl/kpd_scl_dec.v``
     - 289
     - scl
     - data
     - ``assign slice_shift = is_rate1 ? 5'd0 : is_spc ? 5'd1 : ~(5'b11111 << look_level);``
     - ``assign slice_shift = is_rate1 ? 5'd0 : is_spc ? 5'd1 : (5'b11111 << look_level);``
     - test-scl
     - 20261220
     - killed by test-scl (test py3gpp_noiseless failed)
   * - M26
     - ``rtl/scl/kpd_scl_dec.v``
     - 457
     - scl
     - control
     - ``if (state_reg == ST_NODE_EX) begin``
     - ``if (state_reg != ST_NODE_EX) begin``
     - test-scl
     - 20261220
     - killed by test-scl (test model_noisy_n32 failed)
   * - M27
     - ``rtl/scl/kpd_scl_dec.v``
     - 517
     - scl
     - data
     - ``split_reg <= is_spc ? {{(SPLIT_W - 1) {1'b0}}, 1'b1} : {SPLIT_W{1'b0}};``
     - ``split_reg <= is_spc ? {{(SPLIT_W - 1) {1'b0}}, 1'b0} : {SPLIT_W{1'b0}};``
     - test-scl
     - 20261220
     - killed by test-scl (test model_noisy_n32 failed)
   * - M28
     - ``rtl/scl/kpd_scl_node.v``
     - 143
     - scl
     - data
     - ``root_spc   = 1'b0;``
     - ``root_spc   = 1'b1;``
     - test-scl
     - 20261220
     - equivalent: dv/mutants/M28.eqy, proved for the legal root levels (log2 N from 5 to 9); other levels are outside the input's specified range
   * - M29
     - ``rtl/scl/kpd_scl_path.v``
     - 208
     - scl
     - data
     - ``metric = metric | s_cand_pm[parent_index*PM_W+:PM_W];``
     - ``metric = metric & s_cand_pm[parent_index*PM_W+:PM_W];``
     - test-scl
     - 20261220
     - killed by test-scl (test model_noiseless failed)
   * - M30
     - ``rtl/crc/kpd_crc.v``
     - 348
     - crc
     - data
     - ``set_pick  = (|(set_match & set_css_reg)) ? (set_match & set_css_reg) : set_match;``
     - ``set_pick  = (|(set_match & set_css_reg)) ? set_match : (set_match & set_css_reg);``
     - test-crc
     - 20261220
     - killed by test-crc (test two_rntis failed)
   * - M31
     - ``rtl/cfg/kpd_cfg_apb.v``
     - 172
     - cfg
     - control
     - ``setup_error = ~reg_mapped | (s_apb_pwrite & (~reg_writable | reg_value_bad));``
     - ``setup_error = ~reg_mapped | (s_apb_pwrite | (~reg_writable | reg_value_bad));``
     - test-cfg
     - 20261221
     - killed
