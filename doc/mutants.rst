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

The channel estimator's 30 rows, M32 to M61, were drawn the same way from
the seven units of ``rtl/ceq``, where a file belongs to the unit its name
starts with (``kpd_ceq_in_frame.v`` to ``ceq_in``), and the top level is
left out::

   python3 dv/scripts/mutants.py draw --count 30 --seed 20261222 --block ceq

Each of them runs against its unit's own test (``test-ceq_in`` and so on).

The LDPC decoder's 30 rows, M62 to M91, come from the six units of
``rtl/ldpc`` in the same way (``kpd_ldpc_job_derive.v`` belongs to
``ldpc_job``). Generated tables and the top level are left out::

   python3 dv/scripts/mutants.py draw --count 30 --seed 20261221 --block ldpc

Each runs against its unit's own test (``test-ldpc_job`` and so on).
The waiver limit of two rows holds for each block on its own.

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
original RTL with ``sby``, ``eqy`` or ``mcy``. An equivalent row has the status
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

Equivalence proofs
------------------

``make mutants-proofs`` runs the proof of every equivalent row, each in its
own folder under ``build/mutants/proofs/``. The recipe copies the RTL there,
makes the mutant with ``sed`` in a renamed copy of the module, checks that
the new text is on the recorded line and fails unless every task of the
script ends as expected.

Most proofs are miters in ``dv/mutants/``. Both copies of the module share
every input and start in the same state apart from the mutated register,
and the first cycle is a common reset. From the next cycle on, ``sby``
asserts that the outputs are equal, together with an invariant that names
every register of both copies and says where the mutated one may differ.
k-induction closes on that invariant at depth 2 or 3, so the result holds
for any number of cycles and any later reset. Where the script has a
second task, it asserts the mutated register or the masked output equal in
every cycle and is expected to fail, which shows that the miter sees the
mutant. In the channel estimator's scripts it fails in the first cycle
after reset.

A proof of a submodule covers its unit, because the rest of the unit sees
only the submodule's ports. The channel estimator's proofs are these:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Row
     - Module
     - What is shown
   * - M36
     - ``kpd_ceq_in_entry``
     - Every output is equal. ``last_group_reg`` may differ only while no
       run is open (``open_reg`` low). It is read only while a run is
       open, and the beat that opens a run writes it.
   * - M38
     - ``kpd_ceq_in_entry``
     - Every output is equal. ``prev_slot_reg`` of a cell may differ only
       while ``had_run_reg`` of that cell is low. It is read only while that
       bit is set, and the first beat that sets it writes the slot.
   * - M42
     - ``kpd_ceq_in_out``
     - Every output is equal, and ``grp_zero_valid`` is compared while
       ``grp_valid`` is asserted. Without that mask it differs, because the
       mutant drives it high during reset and in the first cycle after,
       with no token. The field only describes a token. The unit
       testbench reads it only with ``grp_valid``, and in the block only
       the packer uses it, on a valid marker.
   * - M56
     - ``kpd_ceq_eq``
     - Every register and output is equal. At ``t_wide = T_LOW`` both
       branches store ``T_LOW``.
   * - M57
     - ``kpd_ceq_eq``
     - Every register and output is equal, ``ev_saturated`` included. At
       ``llr_full = 31`` both branches store 31, and the saturation count
       comes from its own comparison, which the mutant does not touch.

The ``kpd_ceq_in_out`` and ``kpd_ceq_eq`` miters use Bitwuzla, because
Yices did not finish the induction step of the M42 miter, with its ring of
16 beats, in ten minutes.

The LDPC decoder's two proofs share one miter of the job unit, which takes
the derive stage, its divider and the lifting table along:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Row
     - Module
     - What is shown
   * - M65
     - ``kpd_ldpc_job``
     - Every output is equal, and ``hqc_data`` is compared while
       ``hqc_valid`` is asserted. ``job_words_reg`` may differ only while
       the issue stage is empty and no harq command is offered. Every taken
       job writes it, and before the first one ``hqc_data`` differs with no
       command behind it.
   * - M69
     - ``kpd_ldpc_job``
     - Every output is equal, and ``rxc_data`` and ``outc_data`` are
       compared while their valid is asserted. ``job_seq_reg`` may differ
       only while no decode command is offered. Every job that pairs for a
       decode writes it, and drop and missing commands carry no sequence
       number.

Every command of the job unit enters a FIFO in rx, harq or out that writes
only on valid and ready, so a field without its valid reaches nothing. The
job miter takes both copies to power up equal and asserts the register
equalities in every cycle, not only after the reset. This makes no
difference to the result, because the reset in the first cycle overwrites
every register. The miter uses Bitwuzla, which closes the induction in
seconds. Yices did not finish the induction step in ten minutes.

Two rows of the LDPC decoder needed more than the first run. M74 survived,
because no job of the job bench put B exactly on a Kb threshold of BG2. The
vector generator now adds a job on and one just above each of the three
thresholds (B = 192, 560 and 640), and the job with B = 640 kills it. M85
and M88 of ``kpd_ldpc_core`` are the block's two waivers, with their reasons
in the table. M85 only makes the core ready one cycle earlier after a CB,
which the specification allows, and M88 is equivalent by our reasoning, but
a miter of the core with its memories and 384 lanes was not attempted.
M86 hangs the core, and its run used to last until the core bench's
watchdog at two million cycles, about six minutes. The watchdog now fires
after 200,000 cycles plus 64 for each cycle of release hold, well above the
test's longest run of about 43,000 cycles.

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
     - 79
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
     - 487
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
   * - M32
     - ``rtl/ceq/kpd_ceq_cfg.v``
     - 178
     - ceq_cfg
     - data
     - ``if (global_addr == `KPD_CEQ_REG_NOISE_FLOOR) noise_floor_reg <= wdata_reg;``
     - ``if (global_addr != `KPD_CEQ_REG_NOISE_FLOOR) noise_floor_reg <= wdata_reg;``
     - test-ceq_cfg
     - 20261222
     - killed by test-ceq_cfg (test access_types_and_errors failed)
   * - M33
     - ``rtl/ceq/kpd_ceq_cfg.v``
     - 269
     - ceq_cfg
     - control
     - ``end else if (ev_framing[c] && framing_reg != COUNT16_MAX) begin``
     - ``end else if (ev_framing[c] && framing_reg == COUNT16_MAX) begin``
     - test-ceq_cfg
     - 20261222
     - killed by test-ceq_cfg (test random_30_percent_events failed)
   * - M34
     - ``rtl/ceq/kpd_ceq_in_check.v``
     - 332
     - ceq_in
     - data
     - ``wire [RB_W-1:0] s2_rb = (r2_ref_reg == `KPD_CEQ_REF_CORESET) ?``
     - ``wire [RB_W-1:0] s2_rb = (r2_ref_reg != `KPD_CEQ_REF_CORESET) ?``
     - test-ceq_in
     - 20261222
     - killed by test-ceq_in (test basic runs, both reference points failed)
   * - M35
     - ``rtl/ceq/kpd_ceq_in_entry.v``
     - 110
     - ceq_in
     - data
     - ``wire in_key_change = open_reg & ~key_same;``
     - ``wire in_key_change = open_reg | ~key_same;``
     - test-ceq_in
     - 20261222
     - killed by test-ceq_in (assertion a_ring_room)
   * - M36
     - ``rtl/ceq/kpd_ceq_in_entry.v``
     - 127
     - ceq_in
     - control
     - ``last_group_reg   <= {GROUP_W{1'b0}};``
     - ``last_group_reg   <= {GROUP_W{1'b1}};``
     - test-ceq_in
     - 20261222
     - equivalent: dv/mutants/M36.sby (miter ceq_entry_miter.sv), k-induction shows every output of kpd_ceq_in_entry equal from reset, with last_group_reg equal whenever a run is open, and the strict task fails as expected
   * - M37
     - ``rtl/ceq/kpd_ceq_in_entry.v``
     - 156
     - ceq_in
     - control
     - ``s0_valid_reg <= take_beat | (s0_valid_reg & ~s0_go);``
     - ``s0_valid_reg <= take_beat | (s0_valid_reg | ~s0_go);``
     - test-ceq_in
     - 20261222
     - killed by test-ceq_in (assertion a_credit_range)
   * - M38
     - ``rtl/ceq/kpd_ceq_in_entry.v``
     - 231
     - ceq_in
     - data
     - ``prev_slot_reg[cell_index] <= {SLOT_W{1'b0}};``
     - ``prev_slot_reg[cell_index] <= {SLOT_W{1'b1}};``
     - test-ceq_in
     - 20261222
     - equivalent: dv/mutants/M38.sby (miter ceq_entry_miter.sv), k-induction shows every output of kpd_ceq_in_entry equal from reset, with prev_slot_reg of a cell equal whenever had_run_reg of the cell is set, and the strict task fails as expected
   * - M39
     - ``rtl/ceq/kpd_ceq_in_frame.v``
     - 229
     - ceq_in
     - control
     - ``wr_ptr_reg <= {(QUEUE_W + 1) {1'b0}};``
     - ``wr_ptr_reg <= {(QUEUE_W + 1) {1'b1}};``
     - test-ceq_in
     - 20261222
     - killed by test-ceq_in (assertion a_queue_room)
   * - M40
     - ``rtl/ceq/kpd_ceq_in_frame.v``
     - 253
     - ceq_in
     - control
     - ``end else if (found_valid && found_tag == entry[QUEUE_W-1:0]) begin``
     - ``end else if (found_valid || found_tag == entry[QUEUE_W-1:0]) begin``
     - test-ceq_in
     - 20261222
     - killed by test-ceq_in (assertion a_group_next)
   * - M41
     - ``rtl/ceq/kpd_ceq_in_out.v``
     - 90
     - ceq_in
     - data
     - ``wire               start = ~busy_reg & head_valid;``
     - ``wire               start = ~busy_reg | head_valid;``
     - test-ceq_in
     - 20261222
     - killed by test-ceq_in (assertion a_whole)
   * - M42
     - ``rtl/ceq/kpd_ceq_in_out.v``
     - 149
     - ceq_in
     - control
     - ``zero_valid_reg <= 1'b0;``
     - ``zero_valid_reg <= 1'b1;``
     - test-ceq_in
     - 20261222
     - equivalent: dv/mutants/M42.sby (miter M42_miter.sv), k-induction shows every output of kpd_ceq_in_out equal from reset, with grp_zero_valid compared only while grp_valid is asserted. Unmasked it differs during reset and in the first cycle after, where the unmasked task fails as expected
   * - M43
     - ``rtl/ceq/kpd_ceq_dmrs.v``
     - 69
     - ceq_dmrs
     - data
     - ``gold_power[GOLD_W*k+:GOLD_W] = {^(unit[3:0] & taps), unit[GOLD_W-1:1]};``
     - ``gold_power[GOLD_W*k+:GOLD_W] = {^(unit[3:0] | taps), unit[GOLD_W-1:1]};``
     - test-ceq_dmrs
     - 20261222
     - killed by test-ceq_dmrs (test vector failed)
   * - M44
     - ``rtl/ceq/kpd_ceq_dmrs.v``
     - 99
     - ceq_dmrs
     - control
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - test-ceq_dmrs
     - 20261222
     - killed by test-ceq_dmrs (assertion a_latency)
   * - M45
     - ``rtl/ceq/kpd_ceq_est_queue.v``
     - 124
     - ceq_est
     - control
     - ``wr_ptr_reg <= {DEPTH_W{1'b0}};``
     - ``wr_ptr_reg <= {DEPTH_W{1'b1}};``
     - test-ceq_est
     - 20261222
     - killed by test-ceq_est (assertion a_out_in_order)
   * - M46
     - ``rtl/ceq/kpd_ceq_est_smooth.v``
     - 87
     - ceq_est
     - data
     - ``sat_h = {1'b0, {(LS_W - 1) {1'b1}}};``
     - ``sat_h = {1'b0, {(LS_W - 1) {1'b0}}};``
     - test-ceq_est
     - 20261222
     - killed by test-ceq_est (test token failed)
   * - M47
     - ``rtl/ceq/kpd_ceq_est_smooth.v``
     - 277
     - ceq_est
     - data
     - ``s3_slice_cur_reg[part*SLICES+slice]  <= slice_cur[part*SLICES+slice];``
     - ``s3_slice_cur_reg[part*SLICES+slice]  <= slice_cur[part*SLICES-slice];``
     - test-ceq_est
     - 20261222
     - killed by test-ceq_est (test token failed)
   * - M48
     - ``rtl/ceq/kpd_ceq_noise_cell.v``
     - 138
     - ceq_noise
     - control
     - ``{CNT_W{1'b0}});``
     - ``{CNT_W{1'b1}});``
     - test-ceq_noise
     - 20261222
     - killed by test-ceq_noise (test random samples, closes and copies on four cells failed)
   * - M49
     - ``rtl/ceq/kpd_ceq_noise_cell.v``
     - 254
     - ceq_noise
     - control
     - ``end else if (close_apply & ~meas_zero_reg & ~superseded_reg) begin``
     - ``end else if (close_apply | ~meas_zero_reg & ~superseded_reg) begin``
     - test-ceq_noise
     - 20261222
     - killed by test-ceq_noise (test reset values and a copy before any enable failed)
   * - M50
     - ``rtl/ceq/kpd_ceq_noise_cell.v``
     - 302
     - ceq_noise
     - control
     - ``ready_reg <= ready_reg - {{(REQ_W - 1) {1'b0}}, update_done} +``
     - ``ready_reg <= ready_reg - {{(REQ_W - 1) {1'b1}}, update_done} +``
     - test-ceq_noise
     - 20261222
     - killed by test-ceq_noise (assertion a_answer_has_request)
   * - M51
     - ``rtl/ceq/kpd_ceq_noise_div.v``
     - 85
     - ceq_noise
     - data
     - ``diff = {(diff_low[LOW_W] ? diff_high_borrow : diff_high), diff_low[LOW_W-1:0]};``
     - ``diff = {(diff_low[LOW_W] ? diff_high : diff_high_borrow), diff_low[LOW_W-1:0]};``
     - test-ceq_noise
     - 20261222
     - killed by test-ceq_noise (test random samples, closes and copies on four cells failed)
   * - M52
     - ``rtl/ceq/kpd_ceq_noise_scale.v``
     - 162
     - ceq_noise
     - data
     - ``assign scale_mant = zero_div_reg ? {SCALE_W{1'b0}} :``
     - ``assign scale_mant = zero_div_reg ? {SCALE_W{1'b1}} :``
     - test-ceq_noise
     - 20261222
     - killed by test-ceq_noise (test reset values and a copy before any enable failed)
   * - M53
     - ``rtl/ceq/kpd_ceq_eq.v``
     - 185
     - ceq_eq
     - data
     - ``{SLICE_W{1'b0}};``
     - ``{SLICE_W{1'b1}};``
     - test-ceq_eq
     - 20261222
     - killed by test-ceq_eq (test random runs with gaps failed)
   * - M54
     - ``rtl/ceq/kpd_ceq_eq.v``
     - 204
     - ceq_eq
     - data
     - ``high_carry = row_sum[SLICE_W-1:LANE_SELECT_W] + row_carry[SLICE_W-1:LANE_SELECT_W] +``
     - ``high_carry = row_sum[SLICE_W-1:LANE_SELECT_W] - row_carry[SLICE_W-1:LANE_SELECT_W] +``
     - test-ceq_eq
     - 20261222
     - killed by test-ceq_eq (test random runs with gaps failed)
   * - M55
     - ``rtl/ceq/kpd_ceq_eq.v``
     - 328
     - ceq_eq
     - data
     - ``prod_iq_reg[SLICES*lane+2] <= lane_product(h_i, y_q_high, 1'b1);``
     - ``prod_iq_reg[SLICES*lane+2] <= lane_product(h_i, y_q_high, 1'b0);``
     - test-ceq_eq
     - 20261222
     - killed by test-ceq_eq (test random runs with gaps failed)
   * - M56
     - ``rtl/ceq/kpd_ceq_eq.v``
     - 439
     - ceq_eq
     - control
     - ``end else if (t_wide < T_LOW) begin``
     - ``end else if (t_wide <= T_LOW) begin``
     - test-ceq_eq
     - 20261222
     - equivalent: dv/mutants/M56.sby (miter ceq_eq_miter.sv), k-induction shows every register and output of kpd_ceq_eq equal, because at t_wide = T_LOW both branches store T_LOW
   * - M57
     - ``rtl/ceq/kpd_ceq_eq.v``
     - 457
     - ceq_eq
     - data
     - ``if (llr_full > LLR_HIGH) llr_reg[part] <= LLR_HIGH[LLR_W-1:0];``
     - ``if (llr_full >= LLR_HIGH) llr_reg[part] <= LLR_HIGH[LLR_W-1:0];``
     - test-ceq_eq
     - 20261222
     - equivalent: dv/mutants/M57.sby (miter ceq_eq_miter.sv), k-induction shows every register and output of kpd_ceq_eq equal, ev_saturated included, because at llr_full = 31 both branches store 31
   * - M58
     - ``rtl/ceq/kpd_ceq_pack.v``
     - 243
     - ceq_pack
     - control
     - ``write_buffer_wr_ptr_reg <= write_buffer_wr_ptr_reg + push_count;``
     - ``write_buffer_wr_ptr_reg <= write_buffer_wr_ptr_reg - push_count;``
     - test-ceq_pack
     - 20261222
     - killed by test-ceq_pack (assertion a_nre_range)
   * - M59
     - ``rtl/ceq/kpd_ceq_pack.v``
     - 253
     - ceq_pack
     - data
     - ``assign can_skip = ram_empty & ~read_inflight_reg & (read_buffer_count_reg != READ_BUFFER_DEPTH);``
     - ``assign can_skip = ram_empty | ~read_inflight_reg & (read_buffer_count_reg != READ_BUFFER_DEPTH);``
     - test-ceq_pack
     - 20261222
     - killed by test-ceq_pack (assertion a_read_buffer_room)
   * - M60
     - ``rtl/ceq/kpd_ceq_pack.v``
     - 290
     - ceq_pack
     - control
     - ``assign read_buffer_push = do_skip | read_inflight_reg;``
     - ``assign read_buffer_push = do_skip & read_inflight_reg;``
     - test-ceq_pack
     - 20261222
     - killed by test-ceq_pack (test latency_empty_fifo failed)
   * - M61
     - ``rtl/ceq/kpd_ceq_pack.v``
     - 305
     - ceq_pack
     - control
     - ``read_buffer_count_reg  <= read_buffer_count_reg + {2'b00, read_buffer_push} - {2'b00, read_buffer_pop};``
     - ``read_buffer_count_reg  <= read_buffer_count_reg - {2'b00, read_buffer_push} - {2'b00, read_buffer_pop};``
     - test-ceq_pack
     - 20261222
     - killed by test-ceq_pack (assertion a_read_buffer_room)
   * - M62
     - ``rtl/ldpc/kpd_ldpc_cfg.v``
     - 192
     - ldpc_cfg
     - control
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - test-ldpc_cfg
     - 20261221
     - killed by test-ldpc_cfg (test ldpc_cfg_first_access failed)
   * - M63
     - ``rtl/ldpc/kpd_ldpc_cfg.v``
     - 381
     - ldpc_cfg
     - data
     - ``assign s_apb_prdata  = (ack_reg && read_reg) ? rdata_reg : 32'd0;``
     - ``assign s_apb_prdata  = (ack_reg && read_reg) ? 32'd0 : rdata_reg;``
     - test-ldpc_cfg
     - 20261221
     - killed by test-ldpc_cfg (test ldpc_cfg_reset_values failed)
   * - M64
     - ``rtl/ldpc/kpd_ldpc_cfg_fifo.v``
     - 36
     - ldpc_cfg
     - control
     - ``assign level_after_pop = level_reg - {{(LEVEL_W - 1) {1'b0}}, do_pop};``
     - ``assign level_after_pop = level_reg - {{(LEVEL_W - 1) {1'b1}}, do_pop};``
     - test-ldpc_cfg
     - 20261221
     - killed by test-ldpc_cfg (assertion a_level_step)
   * - M65
     - ``rtl/ldpc/kpd_ldpc_job.v``
     - 224
     - ldpc_job
     - data
     - ``job_words_reg <= {JOB_WORDS_W{1'b0}};``
     - ``job_words_reg <= {JOB_WORDS_W{1'b1}};``
     - test-ldpc_job
     - 20261221
     - equivalent: dv/mutants/M65.sby (miter ldpc_job_miter.sv), k-induction shows every output of kpd_ldpc_job equal from reset, with hqc_data compared while hqc_valid is asserted. Unmasked it differs from reset until the first job is taken, where the strict task fails as expected
   * - M66
     - ``rtl/ldpc/kpd_ldpc_job.v``
     - 255
     - ldpc_job
     - data
     - ``assign queue_hits[entry] = queue_valid[entry] && queue_tags[entry*TAG_W+:TAG_W] == pkt_tag;``
     - ``assign queue_hits[entry] = queue_valid[entry] && queue_tags[entry*TAG_W+:TAG_W] != pkt_tag;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed)
   * - M67
     - ``rtl/ldpc/kpd_ldpc_job.v``
     - 259
     - ldpc_job
     - data
     - ``assign own_tag   = pkt_tag == d_tag;``
     - ``assign own_tag   = pkt_tag != d_tag;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed, progress watchdog)
   * - M68
     - ``rtl/ldpc/kpd_ldpc_job.v``
     - 313
     - ldpc_job
     - control
     - ``rx_index_reg <= rx_index_reg + 1'b1;``
     - ``rx_index_reg <= rx_index_reg - 1'b1;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (assertion a_rx_seq)
   * - M69
     - ``rtl/ldpc/kpd_ldpc_job.v``
     - 342
     - ldpc_job
     - data
     - ``job_seq_reg <= {SEQ_W{1'b0}};``
     - ``job_seq_reg <= {SEQ_W{1'b1}};``
     - test-ldpc_job
     - 20261221
     - equivalent: dv/mutants/M69.sby (miter ldpc_job_miter.sv), k-induction shows every output of kpd_ldpc_job equal from reset, with rxc_data and outc_data compared while their valid is asserted. Unmasked they differ from reset until the first job pairs for a decode, where the strict task fails as expected
   * - M70
     - ``rtl/ldpc/kpd_ldpc_job_derive.v``
     - 348
     - ldpc_job
     - control
     - ``div_start    = 1'b1;``
     - ``div_start    = 1'b0;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed, progress watchdog)
   * - M71
     - ``rtl/ldpc/kpd_ldpc_job_derive.v``
     - 363
     - ldpc_job
     - control
     - ``div_start = 1'b0;``
     - ``div_start = 1'b1;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed, progress watchdog)
   * - M72
     - ``rtl/ldpc/kpd_ldpc_job_derive.v``
     - 440
     - ldpc_job
     - control
     - ``if (d_combine && d_stored_len > w_reg) begin``
     - ``if (d_combine && d_stored_len >= w_reg) begin``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed)
   * - M73
     - ``rtl/ldpc/kpd_ldpc_job_derive.v``
     - 452
     - ldpc_job
     - control
     - ``ST_STARTS: if (stream_reg == 3'd7) state_next = ST_DONE;``
     - ``ST_STARTS: if (stream_reg != 3'd7) state_next = ST_DONE;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed)
   * - M74
     - ``rtl/ldpc/kpd_ldpc_job_derive.v``
     - 497
     - ldpc_job
     - data
     - ``else if (b_reg > 21'd640) kb_code_reg <= KB_10;``
     - ``else if (b_reg >= 21'd640) kb_code_reg <= KB_10;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed) after a test was added for it
   * - M75
     - ``rtl/ldpc/kpd_ldpc_job_derive.v``
     - 499
     - ldpc_job
     - data
     - ``else if (b_reg > 21'd192) kb_code_reg <= KB_8;``
     - ``else if (b_reg >= 21'd192) kb_code_reg <= KB_8;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed)
   * - M76
     - ``rtl/ldpc/kpd_ldpc_job_derive.v``
     - 559
     - ldpc_job
     - data
     - ``if (state_reg == ST_Q_WAIT && div_done) q_reg <= div_quotient;``
     - ``if (state_reg != ST_Q_WAIT && div_done) q_reg <= div_quotient;``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed)
   * - M77
     - ``rtl/ldpc/kpd_ldpc_job_div.v``
     - 46
     - ldpc_job
     - data
     - ``assign diff2   = {1'b0, partial} - {2'b00, d2_reg};``
     - ``assign diff2   = {1'b0, partial} + {2'b00, d2_reg};``
     - test-ldpc_job
     - 20261221
     - killed by test-ldpc_job (test ldpc_job_commands failed)
   * - M78
     - ``rtl/ldpc/kpd_ldpc_rx.v``
     - 640
     - ldpc_rx
     - data
     - ``offer_core_reg <= !core_free[0];``
     - ``offer_core_reg <= core_free[0];``
     - test-ldpc_rx
     - 20261221
     - killed by test-ldpc_rx (assertion a_no_second_cb)
   * - M79
     - ``rtl/ldpc/kpd_ldpc_rx_buffer.v``
     - 72
     - ldpc_rx
     - control
     - ``assign bank_we[bank] = fill_en[bank] ? fill_we[bank] : pass_wr_hit;``
     - ``assign bank_we[bank] = fill_en[bank] ? pass_wr_hit : fill_we[bank];``
     - test-ldpc_rx
     - 20261221
     - killed by test-ldpc_rx (test ldpc_rx_random_1 failed)
   * - M80
     - ``rtl/ldpc/kpd_ldpc_rx_stream.v``
     - 88
     - ldpc_rx
     - data
     - ``lanes_below[bit_index] = (bit_index < count);``
     - ``lanes_below[bit_index] = (bit_index <= count);``
     - test-ldpc_rx
     - 20261221
     - killed by test-ldpc_rx (test ldpc_rx_random_1 failed)
   * - M81
     - ``rtl/ldpc/kpd_ldpc_harq_jobs.v``
     - 100
     - ldpc_harq
     - control
     - ``if (done_take) done_seq_reg <= done_seq_reg + 1'b1;``
     - ``if (done_take) done_seq_reg <= done_seq_reg + 1'b0;``
     - test-ldpc_harq
     - 20261221
     - killed by test-ldpc_harq (assertion a_done_after_writes)
   * - M82
     - ``rtl/ldpc/kpd_ldpc_harq_read.v``
     - 231
     - ldpc_harq
     - control
     - ``cursor_valid_reg <= 1'b0;``
     - ``cursor_valid_reg <= 1'b1;``
     - test-ldpc_harq
     - 20261221
     - killed by test-ldpc_harq (assertion a_ar_expected)
   * - M83
     - ``rtl/ldpc/kpd_ldpc_harq_read.v``
     - 413
     - ldpc_harq
     - data
     - ``buffer_read_reg <= buffer_read_reg + 1'b1;``
     - ``buffer_read_reg <= buffer_read_reg + 1'b0;``
     - test-ldpc_harq
     - 20261221
     - killed by test-ldpc_harq (test retransmission_same_base_c1 failed)
   * - M84
     - ``rtl/ldpc/kpd_ldpc_harq_write.v``
     - 296
     - ldpc_harq
     - control
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - test-ldpc_harq
     - 20261221
     - killed by test-ldpc_harq (test retransmission_same_base_c1 failed)
   * - M85
     - ``rtl/ldpc/kpd_ldpc_core.v``
     - 285
     - ldpc_core
     - control
     - ``if (hd_fin && drained) mode <= M_IDLE;``
     - ``if (hd_fin || drained) mode <= M_IDLE;``
     - test-ldpc_core
     - 20261221
     - waived: not equivalent, but no output value changes. The mutant leaves DONE as soon as the pipeline has drained, one cycle before hd_fin is set, so cb_ready rises one cycle earlier after every CB. The hard decisions, hd_seq and hd_iters are final by then, as the LDPC specification (Hard decisions) asks before the next CB is taken, so no check drawn from the specification can tell the two apart. In the bench's 16 CBs and 220 random CBs the write pass always drained before hd_fin, so the earlier accept never meets a write of the old CB
   * - M86
     - ``rtl/ldpc/kpd_ldpc_core.v``
     - 324
     - ldpc_core
     - control
     - ``f2_valid <= 1'b0;``
     - ``f2_valid <= 1'b1;``
     - test-ldpc_core
     - 20261221
     - killed by test-ldpc_core (cycle watchdog)
   * - M87
     - ``rtl/ldpc/kpd_ldpc_core.v``
     - 417
     - ldpc_core
     - data
     - ``s1_fsel <= fwd_ws ? 2'd1 : fwd_pws ? 2'd2 : 2'd0;``
     - ``s1_fsel <= fwd_ws ? fwd_pws ? 2'd2 : 2'd0 : 2'd1;``
     - test-ldpc_core
     - 20261221
     - killed by test-ldpc_core (test ldpc_core failed)
   * - M88
     - ``rtl/ldpc/kpd_ldpc_core.v``
     - 430
     - ldpc_core
     - data
     - ``if (s3_valid && s3_first && !s3_hd) s4_rv <= row_valid[s3_row];``
     - ``if (s3_valid || s3_first && !s3_hd) s4_rv <= row_valid[s3_row];``
     - test-ldpc_core
     - 20261221
     - waived: equivalent by reasoning, proof not attempted. The mutant also reloads s4_rv on later edges of a row and on bubbles that carry a first flag. At every valid read-pass edge in S4 both copies hold row_valid of that edge's row, because a row's bit is set only by its own C2V write, four cycles after its last edge, and the row is read again only after the other R - 1 rows. A two-copy miter would have to carry the APP, C2V and V2C memories of 384 lanes. A shadow of the mutated register in a copy of the core bench matched s4_rv on all 143,519 valid read-pass edges of the bench's 16 CBs and 220 random CBs
   * - M89
     - ``rtl/ldpc/kpd_ldpc_core.v``
     - 583
     - ldpc_core
     - control
     - ``if (rq_pop) rq_rd <= rq_rd + 2'd1;``
     - ``if (rq_pop) rq_rd <= rq_rd - 2'd1;``
     - test-ldpc_core
     - 20261221
     - killed by test-ldpc_core (assertion a_v2c_rd)
   * - M90
     - ``rtl/ldpc/kpd_ldpc_core.v``
     - 599
     - ldpc_core
     - control
     - ``if (!rst_n || accept) row_valid <= {NSLOT{1'b0}};``
     - ``if (!rst_n && accept) row_valid <= {NSLOT{1'b0}};``
     - test-ldpc_core
     - 20261221
     - killed by test-ldpc_core (test ldpc_core failed)
   * - M91
     - ``rtl/ldpc/kpd_ldpc_out_issue.v``
     - 210
     - ldpc_out
     - data
     - ``assign data_room = data_used_reg < DATA_LIMIT;``
     - ``assign data_room = data_used_reg <= DATA_LIMIT;``
     - test-ldpc_out
     - 20261221
     - killed by test-ldpc_out (assertion a_beat_fifo_room)
