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
   * - crc-proof-abstraction
     - weakness
     - The CRC check proof (``make formal``) takes the syndrome and info bits of every path as free values and follows RNTI entries 0 to 3 only, so the deinterleaver and the CRC itself are checked by the CRC bench alone. A whole result lost from the queue needs three decodes, about 130 cycles, which the fault BMC does not reach. Such a fault was caught by ``a_track_result`` in a simulator run by hand but is not in the fault list, whose queue fault drops only the first beat of a result.
   * - plan-proof-abstraction
     - weakness
     - The planner proof (``make formal``) takes the occupancy map, the decode data RAM, the CAM and the divider as free. The CCE count is compared with ``C`` but not with the real number of distinct CCEs, and the masks restored by a rollback are not checked. A fault that keeps the counts of a rolled-back set shows only about 75 cycles after the start, past the fault BMC, and was caught by ``a_commit_whole`` only in a simulator run by hand.
   * - formal-undriven-folded
     - weakness
     - The LLR-buffer sby script runs ``opt -full`` before SymbiYosys makes undriven nets and undefined values free, so ``opt`` may fix them to constants (in the scheduler script this had fixed the descriptor's last symbol, and that script now runs ``setundef -undriven -anyseq`` first). A run by hand of the LLR-buffer proof with ``setundef`` first also passed, but its script is unchanged.
