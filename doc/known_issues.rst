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
   * - bler-reference
     - weakness
     - py3gpp has no list decoder, so ``make bler`` compares against Sionna's list-8 decoder and the project's own. Sionna's keeps only two alternatives a path at rate-1 nodes, so it is slightly weaker than an exact list-8 decoder (``bler.rst``).
