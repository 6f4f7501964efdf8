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
   * - synthesis-margin
     - weakness
     - ``make synth`` of the whole block meets 450 MHz with 16.2 ps to spare on the netlist and 5 ps on the estimate with wires and clock tree. A run on the RTL just before the last decoder change missed by 114.7 ps on a ``kpd_gather`` path whose RTL had not changed, so the result of the whole block moves by over 100 ps between runs. It does not block the release, because every unit's layout (``make pnr``) closes with at least 70.5 ps of setup slack at WC and the release RTL meets the clock, but a change anywhere in the block must be followed by ``make synth``.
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
