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
   * - top-synthesis-gather-path
     - target
     - ``make synth`` of ``kpd_top`` misses 450 MHz by 114.7 ps (estimate with wires +4 ps), on 113 endpoints of ``kpd_gather`` (``walk_slot_reg`` to ``walk_work_reg``). The gather RTL is unchanged and its own ``make synth SYNTH_TOPS=kpd_gather`` meets (+77 ps, estimate +49 ps). The path turned negative when the planner's pass-2 copies and the LLR buffer window entries were added elsewhere in the top.
   * - bler-reference
     - weakness
     - py3gpp has no list decoder, so ``make bler`` compares against Sionna's list-8 decoder and the project's own. Sionna's keeps only two alternatives a path at rate-1 nodes, so it is slightly weaker than an exact list-8 decoder (``bler.rst``).
   * - crc-proof-abstraction
     - weakness
     - The CRC check proof (``make formal``) takes the syndrome and info bits of every path as free values and follows RNTI entries 0 to 3 only, so the deinterleaver and the CRC itself are checked by the CRC bench alone. A whole result lost from the queue needs three decodes, about 130 cycles, which the fault BMC does not reach. Such a fault was caught by ``a_track_result`` in a simulator run by hand but is not in the fault list, whose queue fault drops only the first beat of a result.
   * - plan-proof-abstraction
     - weakness
     - The planner proof (``make formal``) takes the occupancy map, the decode data RAM, the CAM and the divider as free. The CCE count is compared with ``C`` but not with the real number of distinct CCEs, and the masks restored by a rollback are not checked. A fault that keeps the counts of a rolled-back set shows only about 75 cycles after the start, past the fault BMC, and was caught by ``a_commit_whole`` only in a simulator run by hand.
   * - formal-undriven-folded
     - weakness
     - The LLR-buffer sby script runs ``opt -full`` before SymbiYosys makes undriven nets and undefined values free, so ``opt`` may fix them to constants (in the scheduler script this had fixed the descriptor's last symbol, and that script now runs ``setundef -undriven -anyseq`` first). A run by hand of the LLR-buffer proof with ``setundef`` first also passed, but its script is unchanged.
   * - regression-gaps
     - weakness
     - The random regression draws no lost or broken REGs, tick overruns, disabled cells, invalid BWPs, mu above 3, APB errors or COMMIT writes in the tick's cycle, and does not check the TICK_OVERRUN, INPUT_UNPLANNED and INPUT_FRAMING counts. Over 200 seeds it never fills the result queue or the CRC queue and never closes a window early (cover points ``crc_queue_full``, ``sched_crc_queue_full`` and ``llrbuf_input_short``). The test plan names directed tests for each of these.
   * - gls-port-level
     - weakness
     - The netlist test (``make gls``) sees the synthesized block at its ports only. It runs without the bound checker, the internal channel checks and the timing checks of the top-level testbench, matches results within a drain in any order, and takes 15 of the 29 cases (the others reset the block mid-run or read registers that only the running model predicts). Unknown values are checked only by ``make gls-reset``, which runs no traffic.
   * - equiv_kpd_scl
     - test
     - The equivalence check of the routed ``kpd_scl`` (``make equiv``) gives no answer. At the reduced code length of its layout (``KPD_NMAX=128``) three part-selects in the decoder can read past the end of their arrays, and the unknown values that the RTL gives there cannot be proved equal to the netlist. A proof at full size got no answer within an hour.
