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
     - The LLR buffer bench (``two_windows_cancelled``) and the scheduler bench (``two_zero_commits``) cancel two windows of one slot of one cell at their own ports. No top-level case is checked to do so.
   * - snapshot-write-during-job-read
     - weakness
     - No test writes a snapshot during every one of the scheduler's snapshot reads for a job. The write-priority rule is tested for descriptor reads and one snapshot read.
   * - top-synthesis-gather-path
     - target
     - ``make synth`` of ``kpd_top`` misses 450 MHz by 114.7 ps (estimate with wires +4 ps), on 113 endpoints of ``kpd_gather`` (``walk_slot_reg`` to ``walk_work_reg``). The gather RTL is unchanged and its own ``make synth SYNTH_TOPS=kpd_gather`` meets (+77 ps, estimate +49 ps). The path turned negative when the planner's pass-2 copies and the LLR buffer window entries were added elsewhere in the top.
   * - dispatcher-proof-depth
     - weakness
     - Nine of the ten dispatcher properties are proved only to 30 cycles from reset (``make formal``). The FIFO, scheduler and LLR-buffer properties are unbounded.
