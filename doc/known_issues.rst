Known issues
============

Every failing test, missed target, feature not yet built and known weakness
is listed here, one row each. A row of kind ``test`` names a test that is
expected to fail. The test summary reads those rows, so such a test is
reported but does not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Item
     - Kind
     - Reason
   * - pnr
     - feature
     - Place and route (``make pnr``), the equivalence check of the routed netlist and the gate-level reset check are not set up yet. They belong to a release, not to every landing.
   * - two-windows-cancelled
     - weakness
     - No test cancels two windows of one slot of one cell. Cancels with a half-received REG are tested in the LLR buffer bench.
   * - snapshot-write-during-job-read
     - weakness
     - No test writes a snapshot during every one of the scheduler's snapshot reads for a job. The write-priority rule is tested for descriptor reads and one snapshot read.
   * - cancelled-window-queue-slot
     - weakness
     - A cancelled window keeps its entry in the cell's 8-entry window queue until it reaches the head. If the planner reuses that context quickly, window publishing can stall until then. No test reaches it.
   * - dispatcher-proof-depth
     - weakness
     - Nine of the ten dispatcher properties are proved only to 30 cycles from reset (``make formal``). The FIFO, scheduler and LLR-buffer properties are unbounded.
   * - coverage-exclusions-reached
     - weakness
     - Two points of ``dv/coverage_exclusions.txt`` that are excluded as unreachable are hit in the regression (``make regress-coverage SEEDS=200``): the default arm of ``kpd_tab_crc_ones`` (once in each of seeds 7, 99, 106, 113, 140 and 175) and the ``n_min < 5`` branch of ``kpd_rr_frozen`` (seeds 94 and 171, thousands of cycles each). Every path and result of these seeds matched the model, so no wrong output was seen, but the reasons given for the two exclusions do not hold in simulation. The cause has not been traced.
   * - regression-gaps
     - weakness
     - The random regression draws no lost or broken REGs, tick overruns, disabled cells, invalid BWPs, mu above 3, APB errors or COMMIT writes in the tick's cycle, and does not check the TICK_OVERRUN, INPUT_UNPLANNED and INPUT_FRAMING counts. Over 200 seeds it never fills the result queue or the CRC queue and never closes a window early (cover points ``crc_queue_full``, ``sched_crc_queue_full`` and ``llrbuf_input_short``). The test plan names directed tests for each of these.
