Known issues
============

Every failing test, missed target, feature not yet built and known weakness
is listed here, one row each. A row of kind ``feature`` is a feature or check
not yet built. A row of kind ``test`` names a test that is
expected to fail. The test summary reads those rows, so such a test is
reported but does not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Item
     - Kind
     - Reason
   * - synthesis-margin
     - weakness
     - ``make synth`` of the whole block meets 450 MHz on the current RTL with 63.4 ps to spare on the netlist (worst path in ``kpd_llrbuf``) and 3 ps on the estimate with wires and clock tree, short of the 100 ps and 50 ps that a safe margin needs. Two attempts restructured the decoder's sorter-to-partial-sum path and the gather walk path. Both paths then kept at least 53.0 ps and 242.2 ps, but synthesis turned the freed time into area (8.7 % less) and the whole block missed by 47.1, 11.6 and 32.1 ps in three runs on paths in ``kpd_llrbuf``, ``kpd_rr`` and ``kpd_sched`` whose RTL had not changed. Those changes were therefore not taken, and the release RTL stands. A flow setting that holds timing margin in synthesis kept the estimate at 114 to 123 ps in three runs but left the netlist between 25.3 and 115.4 ps, so a margin needs that setting together with shorter paths in ``kpd_rr``, ``kpd_sched``, ``kpd_llrbuf`` and ``kpd_crc``. It does not block the release, because every unit's layout (``make pnr``) closes with at least 129.9 ps of setup slack at WC, but a change anywhere in the block must be followed by ``make synth``.
   * - bler-reference
     - weakness
     - py3gpp has no list decoder, so ``make bler`` compares against Sionna's list-8 decoder and the project's own. Sionna's keeps only two alternatives a path at rate-1 nodes, so it is slightly weaker than an exact list-8 decoder (``bler.rst``). It does not block the release, because the model is within 0.25 dB of both references at every point.
   * - crc-proof-abstraction
     - weakness
     - The CRC check proof (``make formal``) takes the syndrome and info bits of every path as free values and follows RNTI entries 0 to 3 only, so the deinterleaver and the CRC itself are checked by the CRC bench alone. A whole result lost from the queue needs three decodes, about 130 cycles, which the fault BMC does not reach. Such a fault was caught by ``a_track_result`` in a simulator run by hand but is not in the fault list, whose queue fault drops only the first beat of a result. It does not block the release, because the CRC bench checks the CRC and deinterleaver against py3gpp, and every top-level test and regression seed compares every result with the model.
   * - plan-proof-abstraction
     - weakness
     - The planner proof (``make formal``) takes the occupancy map, the decode data RAM, the CAM and the divider as free. The CCE count is compared with ``C`` but not with the real number of distinct CCEs, and the masks restored by a rollback are not checked. A fault that keeps the counts of a rolled-back set shows only about 75 cycles after the start, past the fault BMC, and was caught by ``a_commit_whole`` only in a simulator run by hand. It does not block the release, because the planner bench and every top-level test compare the counts and the mapped candidates with independent models.
   * - regression-gaps
     - weakness
     - The random regression draws no lost or broken REGs, tick overruns, disabled cells, invalid BWPs, mu above 3, APB errors or COMMIT writes in the tick's cycle, and does not check the TICK_OVERRUN, INPUT_UNPLANNED and INPUT_FRAMING counts. Over 200 seeds it never fills the result queue or the CRC queue and never closes a window early (cover points ``crc_queue_full``, ``sched_crc_queue_full`` and ``llrbuf_input_short``). The test plan names directed tests for each of these, and they pass, so this gap does not block the release.
   * - gls-port-level
     - weakness
     - The netlist test (``make gls``) sees the synthesized block at its ports only. It runs without the bound checker, the internal channel checks and the timing checks of the top-level testbench, matches results within a drain in any order, and takes 15 of the 29 cases (the others reset the block mid-run or read registers that only the running model predicts). Unknown values are checked only by ``make gls-reset``, which runs no traffic. It does not block the release, because each routed unit is proved equal to its RTL (``make equiv``), and the RTL runs every check.
   * - plan-copy-wait
     - weakness
     - Pass 1 waits at a cell whose COMMIT copy has not ended, at most about 260 cycles plus the cycles the planner's own reads take from the copy, and pass 2 of other cells does not run during that wait. No target measures this case, and ``make perf-occasion`` and ``make perf-occupancy`` gave the same figures as before the copies overlapped pass 1.
   * - plan-pass2-duration
     - weakness
     - In the ``plan_worst`` case of ``make perf-plan``, with M_MAX raised to 63 at mu 0 to 2, pass 2 takes about 52,400 cycles a cell, so the four cells take about 214,000 cycles, longer than a mu = 2 slot (112,500 cycles). A tick that arrives while pass 2 of its cell still runs waits for it, and with ticks 56,250 cycles apart the last window of such a tick came 5,964 cycles after it. The Plan budget of the specification is met from a tick that finds the planner idle (3,048 cycles), and no budget covers pass 2. The same case at the reset limits was not measured.
   * - llrbuf-cancel-record-wrap
     - weakness
     - Found by reading. A cell remembers the cancelled windows of its last two slots with a cancel, keyed by slot number alone. If no later slot of the cell cancels a window, a record outlives a frame wrap, and a beat of the same slot number and symbol in a later frame that no live window covers is dropped silently where it should raise INPUT_UNPLANNED. Only the error count is affected, never a stored LLR or a result.
   * - input-framing-causes
     - weakness
     - Found by reading the RTL. ``kpd_llrbuf`` also raises INPUT_FRAMING for a malformed beat (``re`` of 9 or more, ``nre`` of 0 or above 8, a PRB above 274, or a beat that runs past PRB 274). The INPUT_FRAMING row of ``interface.rst`` names broken REG continuity only, so a reader of the interface cannot predict these events.
   * - formal_ceq_fault_order_skip_reorder
     - test
     - The planted fault that lets an output entry of ``kpd_ceq_pack`` skip ahead of an older one in the RAM is not caught by the order proof of ``make formal-ceq``. The RAM is first written about 25 cycles after reset, and the fault runs stop at a depth of 24 cycles, which a run reaches in about 4 minutes (``ceq_formal.rst``). The simulator form of the same property catches it (``make formal-ceq-sim``), and every top-level test and seed compares the output order with the model.
   * - ceq-proof-depth
     - weakness
     - Of the channel estimator's properties, six are proved unbounded on the reduced model (8 credits, two cells, PRBs 0 to 7). The rest, among them the FIFO bound, credit conservation, token order within a PRB and whole-PRB release, are bounded at depths 14 and 15, about one to three PRBs after reset (``make formal-ceq``, ``ceq_formal.rst``). Longer traffic is checked by the same properties as assertions in the simulator and by the top-level tests.
   * - ram_drain_with_input_contiguous
     - test
     - The packer's unit test expects one output beat a cycle while its FIFO holds beats and the output is ready. After the output has been stopped until the credits ran out and input goes on, the FIFO drains at one beat a cycle less the rate of new beats (265 beats in 409 cycles), because reads and writes share the single port of the RAM macro (``make test-ceq_pack``). The block's own targets are met: the input takes a beat a cycle with the output ready (``make perf-ceq-throughput``), and the output needs at most three beats in eight. Two RAM banks, or a two-port RAM wrapper, would remove it.
   * - ram_drain_with_input_single_prb
     - test
     - The same with runs of one PRB: 153 beats in 186 cycles (``make test-ceq_pack``), for the same reason.
   * - ceq-synthesis-margin
     - weakness
     - ``make synth-ceq`` meets 450 MHz with 47.5 ps to spare on the netlist, but its estimate with wires and port buffers has stayed between 0 and 7 ps over the last runs, set by the APB read data from ``kpd_ceq_cfg`` to ``s_apb_prdata`` with its 666 ps output budget. Synthesis restructures the block with every change: after a one-register change in ``kpd_ceq_in`` the netlist of the unchanged ``kpd_ceq_eq`` missed by 80.4 ps, until the antenna select of its stage 2 was moved into stage 1. ``kpd_ceq_est`` (47.5 ps) and ``kpd_ceq_noise`` (52.6 ps) are now the closest units. It does not block the release, because every routed unit has at least 178.1 ps of setup slack at WC (``make pnr-ceq``), but a change anywhere in the block must be followed by ``make synth-ceq``.
   * - ceq-regression-saturation
     - weakness
     - In the 500 random seeds of ``make regress-ceq-cov`` about three quarters of the LLRs checked are at ±31, and in 185 seeds at least 95 % are, as the generator draws its SNR, amplitude and LLR_SCALE. A saturated LLR still checks the sign and the saturation count, but not the arithmetic below it. It does not block the release, because the directed scenarios, the unit benches and the chain test run at moderate scales and compare every LLR with the model.
   * - ceq-regression-gaps
     - weakness
     - The random seeds never hit the cover points ``ceq_marker_no_prb`` and ``ceq_reset_mid_run``, draw beat gaps of at most three cycles and use DMRS reference point 1 only on CORESET 0. Directed scenarios cover each of these (``make coverage-ceq``).
   * - ceq-copy-at-once-timing
     - weakness
     - Found by reading, not by a test. The model applies the copy that a COMMIT makes for a cell without a previous run at its next APB access or run start, and the RTL in the cycle after the COMMIT write. If the ``tlast`` beat of a dropped run falls between the two, the model and the RTL could use different ``alpha`` values for that update. No test has produced the case.
   * - ceq-in-bench-copy-rule
     - weakness
     - The unit bench of ``kpd_ceq_in`` predicts the copy of a COMMIT with the rule from before a held first beat counted as a run, and does not check the ``close_alpha`` output. It passes because it never writes COMMIT during such a hold. The two top-level scenarios ``commit_after_first_beat_antennas`` and ``commit_alpha_close_in_flight`` check both (``make test-ceq-top``).
   * - read_rate_latency_100
     - test
     - The AXI master's unit test expects the stored words of one CB to reach rx at 0.95 words a cycle or more with a memory that answers after 100 cycles. It measures 792 words in 834 cycles, 0.9496 (``make test-ldpc_harq``). Eight bursts of 16 beats fill the 128-beat read buffer, a burst leaves the buffer only once its last beat is in (so that a burst with an error response can be turned into zeros), and each buffer slot is therefore held about 135 cycles. No budget of the block depends on this rate: the retransmission latency and load runs meet their limits (``make perf-ldpc-latency``, ``make perf-ldpc-load-retx``). A larger read buffer, or per-beat zeroing, would remove it.
   * - ldpc-release-checks
     - feature
     - ``kpd_ldpc`` is at 0.1 and has not been through its release checks. In the committed RTL it has not been synthesized, laid out or proved equal to a netlist, it has no gate-level run, its coverage and proofs are not yet part of ``make check``, and its long random regression and accuracy run have not been recorded. Its unit, model, top-level, random, mutant and performance targets run in ``make check``.
   * - ldpc-derivation-rate
     - weakness
     - The job unit derives a job in about 110 cycles with its one divider, so a stream of very small TBs is limited to about one job per 110 cycles. No budget covers it, and the derivation of job n + 1 overlaps the decoding of job n.
   * - ldpc-missing-packet-limit
     - weakness
     - A packet whose job is not pushed waits with TREADY low, and the job FIFO holds eight jobs. If more than eight pushed jobs lose their packets in a row while the next packet belongs to a job that cannot be pushed yet, the input waits until software clears the block by reset. This follows from the pairing rules of the interface.
   * - ldpc-all-zero-crc
     - weakness
     - The CRCs start from zero, as TS 38.212 section 5.1 defines them, so an all-zero TB passes both. A transmission with no systematic LLRs, or zero LLRs, decodes to zeros and reports a passing CRC. Software must not take a passing CRC of such a transmission as a decoded TB.
   * - ldpc-et-drain
     - weakness
     - With early termination on, the core drains its pipeline at the end of every iteration before it judges the flags, about 15 to 40 cycles an iteration (``ldpc_schedule_report.txt``). No budget runs with early termination on.
   * - ldpc-simulator-subset
     - weakness
     - ``make test-ldpc-top-sim`` runs the base, ``tb_`` and reset scenarios in the simulator. The corner-case and design-review scenarios run under Verilator only (``make test-ldpc-top``), because they took half an hour in the simulator on a loaded machine. All 40 passed once in the simulator.
   * - ldpc-core-file-size
     - weakness
     - ``kpd_ldpc_core.v`` holds about 600 lines of logic, at the limit at which the house style splits a module.
   * - formal_ldpc_fault_rx_owner_core_0
     - test
     - A planted fault that hands a CB buffer to core 0 while core 0 owns the other buffer is not caught by the rx proof of ``make formal-ldpc``, because no buffer reaches its hand-off within the proof's 16 cycles. Its simulator twin catches it (``make formal-ldpc-sim``). The proof is not yet part of ``make check``.
   * - formal_ldpc_fault_rx_hand_younger
     - test
     - The same for a fault that hands a younger CB's buffer over first: the hand-off lies past the depth of 16 cycles, and the simulator twin catches it.
   * - formal_ldpc_fault_core_rotation_early
     - test
     - A fault that records a column's rotation one stage early is not caught by the core proof at depth 20, because within 22 cycles every read of a column after a write-pass write takes the forwarded value. The simulator twin catches it, and so does every decode test of the core.
   * - formal_ldpc_fault_harq_buffer_overfill
     - test
     - A fault that lets harq's read buffer take more than 128 beats needs more than 128 beats of reads, far past the harq proof's depth of 14 cycles. The simulator twin catches it.
   * - ldpc-top-checkers
     - weakness
     - The top-level testbench of ``kpd_ldpc`` (``make test-ldpc-top``) does not bind the units' checkers of ``dv/sva``. They run in each unit's own bench, where the stimulus is drawn by the bench, and the top level checks every output, burst and memory word against the model, but an internal handshake rule broken only under top-level traffic would show as a wrong output, not as an assertion.
