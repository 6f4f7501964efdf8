Design review
=============

The plan was reviewed twice before the design work it covers. Each review
started from the requirements and the plan alone, worked concrete cases
through the plan step by step (operations meeting on one state, full queues,
errors and resets in mid-operation), recomputed its budgets and kept only the
faults that a failing case could show. Each row gives the failing case, its
severity, what the design does about it and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Buffers bound at publish time. Four filling windows hold every buffer while the TLASTs that would close them wait behind a fifth cell's first beat, so the stream deadlocks.
     - high
     - Contexts are separate from buffers. A buffer is bound at a window's first beat and only the head window of a cell is open. A window without a free context is dropped.
     - Top level ``four_cells_aligned`` (longest TREADY-low stretch against a bound from the work in flight) and ``four_windows_one_cell``.
   * - 2
     - An occasion whose sets were all dropped gets no verdict, keeps its buffer, and after four such slots the input stalls.
     - high
     - A context with no decodes is cancelled. Contexts are freed when closed, committed and fully answered, a count of zero included.
     - Top level ``cancelled_window`` (eight slots, cancels before, during and after the input).
   * - 3
     - Beats carried no slot, so a missing slot of input shifted every later slot's LLRs into the wrong window.
     - high
     - TUSER carries the slot. The head window matches on slot and symbol, a newer slot closes it early and an older slot is dropped.
     - Top level ``slot_omitted_repeated``.
   * - 4
     - Limits checked only after a whole set. A 120-decode USS set overran the 64-entry lists and the key CAM.
     - high
     - Both counts are checked at every new decode and CCE, and the set is rolled back at the first overflow. M_MAX above 63 is refused.
     - Planner unit test ``plan_uss_120_rollback``, configuration unit test ``m_max_range``, top level ``overbooking``.
   * - 5
     - A datapath reset with the result port stalled mid beat set either lost new results or posted old ones.
     - medium
     - The queue empties at once and only a started beat set finishes.
     - CRC unit test ``dp_reset`` and top level ``resets_mid_traffic`` (15 results queued, port stalled mid beat set).
   * - 6
     - CORESET 0 off the 6-RB grid could not be described, so every common DCI failed.
     - high
     - Each CORESET has an RB offset and rows are indexed by BWP-relative PRB.
     - Gather unit test ``offset_and_scattered_bitmap`` and top level ``coreset0_si``.
   * - 7
     - The CRC check could not learn A, the masks, the context or the header fields.
     - medium
     - The scheduler pushes every issued descriptor into a 16-entry queue popped once per verdict, and the CRC check keeps a snapshot copy.
     - CRC unit tests ``size_a1``, ``size_a11`` and ``padding_nonzero``, top level ``small_sizes_two_rntis``.
   * - 8
     - The QCL-TypeD rule was applied per cell, so intra-band PCell CSS and SCell USS on different beams were both decoded.
     - medium
     - Cells of one band group that tick together share the symbol record, CSS of every cell first.
     - Planner unit test ``plan_qcl_band_group`` and top level ``qcl_band_group``.
   * - 9
     - With decoder 0 preferred, four cells with four windows each kept a decode in flight 65 % of the slot.
     - high
     - The dispatcher prefers an idle decoder. The design budget is 560 cycles a decode.
     - ``make perf-occupancy``: 42.8 % with one window and 50.3 % with four windows per cell and slot, no TREADY-low cycle.
   * - 10
     - Eight CCE maps per slot were too few for three one-symbol CORESETs at symbols 0, 1 and 2.
     - high
     - Maps are held per window, CORESET and start symbol for the real bound.
     - Planner unit test ``plan_three_coresets``.
   * - 11
     - Pass 1 could not meet its budget with a one-bit divider, and beats of the previous slot were held while it ran.
     - medium
     - Only uncovered beats are held, only during pass 1. The divider is radix 4 and Y is computed once per CORESET and tick.
     - Top level ``plan_commit_symbol13`` and ``make perf-plan`` (3,923 cycles to the last publish).
   * - 12
     - An occasion that starts inside a window and ends after it is dropped.
     - low
     - Kept as a limitation and flagged as OCCASION_CROSSING. The other sets still map.
     - Planner unit test ``plan_crossing_occasion``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 13
     - A buffer reused for a later slot still holds an old slot's rows. If the REGs of a CSS candidate are lost, the old DCI decodes again and is posted with the new slot.
     - high
     - Every row has a written bit, cleared when the buffer is bound. An unwritten row reads as zero LLRs.
     - Gather unit test ``rows_not_written`` and top level ``stale_buffer_lost_regs``.
   * - 14
     - Four contexts per cell cannot hold a legal four-window slot while the previous slot's last window decodes, so every second slot loses its last window.
     - high
     - Eight contexts per cell, with descriptor lists and window FIFO entries to match.
     - Top level ``four_windows_consecutive``.
   * - 15
     - Two snapshots per cell are overwritten while older occasions still decode, so a stalled slot uses a newer BWP's geometry and RNTIs.
     - high
     - Every context has its own snapshot, freed with the context.
     - Top level ``stall_bwp_switch``.
   * - 16
     - Cancelling a window after its first beat leaked its buffer, and after four such events the input stopped.
     - high
     - A cancel frees a bound buffer and removes the window from its cell's FIFO.
     - LLR buffer unit tests ``cancel_before``, ``cancel_during`` and ``cancel_after``, top level ``cancelled_window``.
   * - 17
     - An occasion at symbol 0 waited for the window's symbol 2 before decoding and missed the 7,600-cycle limit.
     - high
     - A descriptor is issued once the symbols it needs have arrived. The gather reads completed symbols while later ones are written, writes first.
     - Scheduler unit test ``ready_by_symbol``, top level ``early_issue`` and ``make perf-occasion`` (6,158 cycles against 7,600).

Review of the channel estimator
-------------------------------

The plan of ``kpd_ceq`` was reviewed once by reading, against the
requirements and the engine's LLR stream, in ordinary operation, at limits,
errors and mode changes, and against its budgets.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - The LS estimate was taken as sign flips and swaps only. Those multiply by ±1 or ±j, so with h = 1 and r = (1+j)/√2 the estimate came out as e^(jπ/4), and one of the two LLRs of every RE was zero even without noise.
     - high
     - The estimate is y·conj(r), one add or subtract per part. The factor 1/√2 is folded into LLR_SCALE.
     - Top level ``c1_ls_signs`` (noise-free, h = 1 and a rotated h, every DMRS sign pair, every LLR with the transmitted sign at full scale), with the model's demapper signs checked against py3gpp's ``nrSymbolDemodulate`` (``make test-ceq-model``).
   * - C2
     - Two CORESETs of a cell overlapping in PRBs 0 to 47 of symbol 0 with different N_ID or reference point were both equalized against their own DMRS. The engine kept one copy, and the run with the wrong DMRS also put signal-sized samples into the noise sum.
     - high
     - The first run that carries a PRB in a cell's symbol owns it. A later copy is dropped with its noise samples and counted in OVERLAP. Overlap is a stated limit.
     - Top level ``c2_overlap_order`` (CORESET 0 and CORESET 1 overlapping, sent in both orders: LLRs, OVERLAP and the noise estimate match the model).
   * - C3
     - One Gold jump of up to 16 cycles per run start and per PRB gap. A bitmap of alternating groups gave 352 stall cycles in one run, and a run sending every other PRB took 2,144 cycles for 405 beats.
     - medium
     - The jump is pipelined, one stage per distance bit, and takes a new PRB every cycle, so run starts and gaps cost nothing.
     - Top level ``c3_gapped_throughput`` and ``make perf-ceq-throughput`` (alternating-group bitmaps and every-other-PRB runs in four cells: ``tready`` never low without backpressure except for the noise-update wait, which is measured).
   * - C4
     - A framing error showed only on the beat after the bad PRB, when its payload was already packed and queued (the engine saw a partial REG) and its DMRS had been used for the neighbour's interpolation and the noise sum. A key change without run end dropped the next, intact run.
     - medium
     - ``kpd_ceq_in`` releases a PRB only when its three groups are in. A key change closes the old run and starts a new one with that beat.
     - Top level ``c4_missing_group`` (a missing group at mid-run, at the run's last PRB and before a key change; the next run, of the same and of another cell, is intact), and the whole-PRB release proof (``make formal-ceq``).
   * - C5
     - COMMIT took effect at the next symbol boundary, but BWP switches happen at slot boundaries. A COMMIT written between two runs of slot 9 gave the rest of slot 9 the new BWP's descriptors.
     - medium
     - COMMIT copies at the cell's next slot boundary in the stream (the first run with another slot), as the engine's does at its next tick.
     - Top level ``c5_commit_slot`` (COMMIT written between runs of one slot and mid-run: the switch happens exactly at the next slot's first run).
