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
     - Top level ``plan_commit_symbol13`` and ``make perf-plan`` (2,922 cycles to the last publish, 3,048 in its worst case ``plan_worst``).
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

Review of the LDPC decoder
--------------------------

The plan of ``kpd_ldpc`` was reviewed once by reading, by three reviewers
who each took one kind of failure (ordinary operation; limits, errors and
mode changes; budgets), with the base graphs and rate-matching functions of
py3gpp at hand.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - An rv 2 retransmission of the load slot (TBS 53,288, Zc 352, k0' = 11,512, k0' + E = 26,452 > Ncb' = 23,128) wraps the buffer, so all 46 rows are decoded: 316 circulants an iteration and at least 35,392 cycles per core against the 33,750 budget. A one-CB rv 2 retransmission at Zc 384 needs about 3,700 to 4,000 cycles against 3,600.
     - high
     - The budgets name the transmission and its rows. New data keeps 60 % of the slot and 3,600 cycles. A slot in which every cell retransmits at full length must finish within one slot, and its one-CB latency within 4,400 cycles.
     - ``make perf-ldpc-load-new``, ``make perf-ldpc-load-retx`` and ``make perf-ldpc-latency`` (rv 0 and rv 2), each with its cycles.
   * - L2
     - With a read-shift-subtract-min-write pipeline of about 8 cycles, row 4 of BG1 ({0, 1, 26}) stalls at least 7 cycles every iteration, and one column-order rule shared by reads and writes gave about 3,000 cycles for the 24-row decoder case against 2,400.
     - high
     - The pipeline from last read to first write is at most 8 cycles. Each row has a generated read order and a separate write order, extension rows may be permuted, the generator runs a cycle model of the pipeline, and a read may take the value forwarded from the write stage.
     - ``make perf-ldpc-decoder`` (the 24-row case, circulant and stall cycles per iteration, checked against the generator's cycle model).
   * - L3
     - The write pass forms APP = V2C + C2V_new, but no V2C was kept, and the APP read port is busy every cycle with the next layer, so V2C could not be read again.
     - high
     - A 1R1W variable-to-check store in each core carries V2C from the read pass to the write pass.
     - Every decode test (``make test-ldpc-core-model`` compares every hard decision with the model), and the store's depth bound in the core's bound checker.
   * - L4
     - Job N's packet lost its TLAST. The plan dropped beats to the next TLAST, so job N + 1's packet went with it and every later job decoded its successor's LLRs into its own HARQ buffer, for good.
     - high
     - Packets pair with jobs by tag. A new tag ends the packet, a later job's packet closes the jobs before it as packet missing, and an unknown tag waits for its push.
     - Top level ``tb_lost_tlast``, ``tb_lost_packet``, ``tb_orphan_packet`` and ``tb_packet_before_push``: every later job decodes its own LLRs and the HARQ memory matches the model.
   * - L5
     - Job N (rv 0, write-back) and job N + 1 (rv 2, combining, same base), pushed back to back with C = 1: job setup overlaps, so N + 1's reads were issued while N's writes had not been issued. A count of writes outstanding was zero, the reads returned stale memory, and N + 1's write-back destroyed N's soft bits.
     - high
     - A combining job's first read waits until every write of every earlier job has been issued and answered, counted per job.
     - Top level ``tb_harq_back_to_back`` with a slow write channel, under the memory model's check of every read against earlier jobs' writes; ``retransmission_same_base_*`` of ``make test-ldpc_harq``; the message-level model ``harq_order.m`` (``make model-ldpc``).
   * - L6
     - rv 0 with write-back left 467 words; rv 2 combined with write-back off and its status returned 723; rv 3 then combined words 467 to 722, which held another TB's soft bits.
     - high
     - The status returns the length in memory (the old one when write-back is off), and the old length counts as 0 when combine is off.
     - Top level ``dr_l6_writeback_off`` (rv 0, rv 2 with write-back off, rv 3).
   * - L7
     - Lengths mixed LLRs and words: after rv 2 the status returned 723 words (23,136 LLRs), and the third transmission was refused because 23,136 > Ncb' = 23,128.
     - medium
     - Lengths are words everywhere, W = ⌈Ncb'/32⌉, and lanes past Ncb' are zero.
     - Top level ``dr_l7_three_tx`` (three transmissions of a TB whose Ncb' is not a multiple of 32).
   * - L8
     - Qm 8 streams each update their word every beat. On single-port banks a read-modify-write costs two accesses, so the input ran at 0.5 beats a cycle, and with E/Qm = Ncb' two streams hit the same word in the same beat (0.67).
     - medium
     - Streams collect whole words, updates of one word from several streams merge before the bank, and banks have queues. The input target applies for E ≤ Ncb', and with repetition the rate must stay at or above 0.5.
     - ``make perf-ldpc-input`` (Qm 2, 4, 6 and 8, with and without repetition, and E/Qm = Ncb').
   * - L9
     - MAX_ITER written between CB 3 and CB 4 of a TB could give one TB two iteration limits in the RTL but not in the model.
     - low
     - MAX_ITER and AXI_ATTR are copied into the job at the push, and a job starts at its pop, only while ENABLE is set.
     - Top level ``tb_maxiter_enable_mid``; the copy at push in ``make test-ldpc_cfg``.
   * - L10
     - nrRateMatchLDPC accepts one layer only, and nrRateRecoverLDPC fails when E is an exact multiple of Ncb'.
     - low
     - The generator computes E_r for NL layers and matches each CB alone with its own E_r, and does limited-buffer rate matching itself. The test plan says so.
     - ``make test-ldpc-model`` (the generator's rate matching against the model's recovery for NL 1 to 4 and limited buffers, and the model against nrRateRecoverLDPC where the package works).
   * - L11
     - A reset in the middle of an output packet left the sink's packet open. A retransmission pushed before the previous status returned had no stored length to give.
     - low
     - The memory system, LLR source and sinks are reset with the block, and the interface document gives the stored-length formula with an example.
     - Top level ``tb_reset_mid`` (sinks and memory reset with the block, an APB access in the first cycle after) and ``dr_l11_formula_b2b``.
   * - L12
     - E_r ≤ 16·Ncb' had not been checked against real allocations. It holds: the largest ratio found is about 6.8 (MCS table 3, lowest MCS, TB scaling 0.25; 1.7 for table 1).
     - low
     - The figure is in the plan, and the limit stays.
     - Top level ``dr_l12_e_limit`` (E_r = 16·Ncb' decoded, and just above it a descriptor error); ``make test-ldpc_job`` at the same points.
