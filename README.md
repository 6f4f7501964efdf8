# Kenton-PDCCH

Kenton-PDCCH is a 5G NR UE PDCCH blind-decoding engine in Verilog-2005. It
takes the demapped LLRs of the control region of up to four serving cells,
plans the candidates of every slot at the cell's slot tick, decodes them with
a CRC-aided list-8 polar decoder and posts every DCI whose CRC and RNTI match.
It runs on one clock, aimed at 450 MHz on ASAP7.

This is release 1.0 (the VERSION register reads `0x01000000`). Every feature
below is built and checked, and `doc/known_issues.rst` lists no failing test
and no open weakness that can lose, corrupt or duplicate a DCI or stop the
input.

```
 slot tick ──► kpd_cfg ──► kpd_plan ──► windows ──────────► kpd_llrbuf ◄── LLR stream (AXI4-Stream)
                  ▲           │                               │ (4 buffers)
 APB4 ────────────┘           └─► descriptors, snapshots      ▼
                                     kpd_sched ──► kpd_gather ──► kpd_rr ──► kpd_scl ──► kpd_crc ──► results (AXI4-Stream)
                                        ▲         (descramble)   (rate      (list-8     (CRC, RNTI,    irq
                                        └──────── verdicts ◄──────recovery)  decoder)    queue) ◄──┘
```

## Documents

- `doc/interface.rst`: ports, LLR stream, slot tick, results, registers,
  configuration RAM, resets and the outcome where requests meet.
- `doc/specification.rst`: the behaviour that the RTL and the reference model
  implement, bit for bit.
- `doc/design_review.rst`: faults found in review and the tests that cover them.
- `doc/testplan.rst`, `doc/formal.rst`, `doc/mutants.rst`, `doc/bler.rst`: the
  test plan and cover points, the proofs, the mutant table (deliberate test
  bugs, applied to copies only) and the BLER comparison.
- `doc/known_issues.rst`: known weaknesses, each with the reason it does not
  block the release.
- `syn/README.rst`: synthesis, layout, gate-level simulation and equivalence,
  with their settings and results.
- `sw/kpd_regs.h`: register header for software.
- `tools/README.rst`: which tool runs each step and their versions.

## Features

- Four serving cells, each with four BWPs of three CORESETs and ten search-space
  sets, in a shadow and an active configuration bank. A COMMIT copy takes
  effect at the cell's next slot tick.
- Per-slot planning: monitoring test from periodicity, offset and duration,
  occasions from the symbol bitmap, the QCL-TypeD rule within a cell and
  across a band group, windows of up to three symbols, the candidate hash with
  per-CORESET multiplier, modulus and seed, merging of identical decodes,
  blind-decode and CCE limits with whole-set rollback, overbooking on the
  primary cell, carrier-aggregation limits and the 3+1 size budget.
- Four LLR buffers with a written bit per REG row, eight contexts per cell
  with their own configuration snapshot, and decodes issued as soon as the
  symbols they need have arrived.
- Interleaved and non-interleaved CCE-to-REG mapping in PDCCH order, CORESETs
  off the 6-RB grid, and Gold descrambling 16 LLRs a cycle after a state jump.
- Polar rate recovery (repetition, puncturing, shortening) with the frozen
  set, and two Fast-SSCL list-8 decoders (rate-0, rate-1, repetition and SPC
  nodes) behind an in-order dispatcher.
- CRC-24 with RNTI unmasking and matching, padding check, SS-set choice,
  path-metric margin and a 16-entry result queue.

## Running the checks

```
make check
```

`make check` is the sign-off set that CI runs through `.ci/run`, which
installs py3gpp and NumPy first. It runs `make lint` (Verilator with `-Wall`
and slang on the RTL) and `make elab` (the synthesis tool's design rules: no
latch, combinational loop, undriven or multiply driven net), which must pass
outright, for the engine, `kpd_ceq` and `kpd_ldpc`, and then the targets of
five groups, `CHECK_JOBS` at a time (from the number of cores), longest
first:

- `make test`: the table check against py3gpp, every unit test, the
  top-level tests under Verilator and under the simulator, 60 seeds of the
  constrained-random regression (`make regress-ci`) and the performance
  targets;
- the same for `kpd_ceq`, also run by `make test`: its unit tests, the model's
  self-tests against py3gpp (`make test-ceq-model`), the top-level scenarios
  under Verilator and the simulator (`make test-ceq-top`,
  `make test-ceq-top-sim`), 20 random seeds (`make regress-ceq-ci`), the chain
  into the engine (`make test-ceq-chain`) and its performance targets;
- the same for `kpd_ldpc`, also run by `make test`: its unit tests, the
  table checks against py3gpp (`make test-ldpc-tables`), the model's
  self-tests (`make test-ldpc-model`), the core against the model over every
  lifting size (`make test-ldpc-core-model`), the top-level scenarios under
  Verilator and the simulator (`make test-ldpc-top`, `make test-ldpc-top-sim`),
  10 random seeds (`make regress-ldpc-ci`) and its performance targets;
- `make coverage` and `make coverage-ceq`: line and branch coverage of each
  block's RTL with its test plan's cover points;
- `make formal`, `make formal-sim`, `make formal-ceq` and `make formal-ceq-sim`:
  the proofs, and the same properties as concurrent assertions in the
  simulator, with `make mutants-proofs` (the equivalence proofs of the
  mutants that no test can kill);
- `make mutants-ci`: the mutant table (30 rows of each block) run against
  each unit's own tests.

It ends with one `N passed, M failed` line. A test listed in
`doc/known_issues.rst` is reported there and does not fail the run. Each
target can also be run alone.

The release checks run outside CI:

| Target | What it does |
|---|---|
| `make synth` | synthesizes and times the whole block at the slow corner (`make synth-ceq` does the same for `kpd_ceq_top`) |
| `make pnr` | synthesizes each unit and takes it through the stock OpenROAD flow to a routed layout, checked at the WC and BC corners |
| `make equiv` | proves each routed unit netlist equal to its RTL |
| `make gls` | runs the main-path case on the synthesized block with the PDK's cell models |
| `make gls-reset` | starts the synthesized block from unknown values and checks that every control output is known after reset |
| `make regress SEEDS=N` | runs N seeds of the constrained-random regression (`SEED0` sets the first) |
| `make regress-coverage SEEDS=N` | the same with line, branch and cover-point coverage |
| `make bler` | the BLER comparison with the model and two floating-point list-8 references (installs Sionna in a venv under `build/`, about 6 GB) |
| `make pnr-ceq`, `make equiv-ceq` | the same layout and equivalence for the units of `kpd_ceq` |
| `make gls-ceq`, `make gls-ceq-sim`, `make gls-ceq-reset` | a top-level case of `kpd_ceq` on its synthesized netlist in two and four states, and its reset from unknown values |
| `make regress-ceq-cov SEEDS=N` | N random seeds of `kpd_ceq` with coverage (`RCOV_REUSE=1` runs the last seeds again on changed RTL) |
| `make model` | the protocol models of the LDPC decoder's HARQ order and CB pipeline (needs Debian's `rumur` package) |
| `make regress-ldpc SEEDS=N`, `make test-ldpc-top-long` | N random seeds of `kpd_ldpc`, and its largest TB (C = 152) |
| `make ldpc-accuracy` | the LDPC decoder's bit-true model against a floating-point decoder of the same schedule, at 1 % BLER |
| `make ceq-accuracy` | the fixed-point chain of `kpd_ceq` and the engine's decoder model against a floating-point estimator and list-8 decoder, at 1 % BLER |

The commands of the synthesis, layout, simulation and equivalence tools are
in `tools/` (see `tools/README.rst`).

## Measured results

Each figure names the make target that measured it, on the current RTL:
release 1.0 with the plan-time and cancel-record fixes in `kpd_cfg`,
`kpd_plan` and `kpd_llrbuf`. Rows marked 1.0 were measured on release 1.0
and not again. The customer's target is in the third column.

| Figure | Result | Target | Target of `make` |
|---|---|---|---|
| Decode at N = 512, K = 164, first channel LLR to last path | 558 cycles | 640 (design budget 560) | `perf-decoder` |
| mu = 3 occasion, 20 decodes at N = 512, last result after the CORESET's last LLR | 6,158 cycles | 7,600 | `perf-occasion` |
| Four mu = 3 cells at their limits, 64 slots, skewed ticks, one window per cell and slot | 42.8 % of cycles with a decode in flight, TREADY never low | under 60 %, no backpressure | `perf-occupancy` |
| The same with four windows per cell and slot | 50.3 %, TREADY never low | under 60 %, no backpressure | `perf-occupancy` |
| Four simultaneous ticks with COMMIT to the last window published | 2,922 cycles; 3,048 in the worst case (`plan_worst`: cells at mu 0 to 2, each with three interleaved CORESETs and ten sets on all 14 symbols, 16 windows) | 4,000 | `perf-plan` |
| Gap at 1 % BLER to Sionna's floating-point list-8 decoder (K = 36/E = 216, K = 76/E = 432, K = 164/E = 864) | 1.0: 0.014, 0.004, -0.012 dB | 0.25 dB | `bler` |
| The same gap to the project's own floating-point list-8 decoder | 1.0: 0.076, 0.015, 0.024 dB | 0.25 dB | `bler` |
| Line and branch coverage of the RTL | 99.7 % (1,032 of 1,035), 99.8 % (1,055 of 1,057), all 62 cover points | 90 % | `coverage` |
| Constrained-random regression, seeds 1 to 500 | 1.0: 500 passed, 0 failed | every seed passes | `regress` |
| `make check`, the set that CI runs, engine, `kpd_ceq` and `kpd_ldpc` together | 1,814 passed, 0 failed (the known failures of `doc/known_issues.rst` apart), in 58 minutes through `.ci/run` on a clean clone on an 8-core machine | every check passes | `check` |
| Worst setup slack at 450 MHz, slow corner, after synthesis of the whole block (netlist; estimate with wires and clock tree) | +63.4 ps; +3 ps | no negative slack | `synth` |
| Units routed with no unrouted net, no DRC violation and no negative setup or hold slack at WC and BC, 450 MHz | 8 of 8 (worst: 129.9 ps setup at WC in `kpd_llrbuf`, 12.7 ps hold at BC in `kpd_sched`); `kpd_cfg`, `kpd_plan` and `kpd_llrbuf` laid out again, the other five from 1.0 | every unit | `pnr` |
| Routed unit netlists proved equal to their RTL | 8 of 8 (`kpd_scl` at its reduced layout size); `kpd_cfg`, `kpd_plan` and `kpd_llrbuf` again, the other five from 1.0 | every unit | `equiv` |
| Main path on the synthesized block with the cell models | passes, its DCI matches the model (7,695 cycles) | passes | `gls` |
| Control outputs after reset from unknown values (`s_apb_pready`, `s_apb_pslverr`, `s_axis_llr_tready`, `m_axis_dci_tvalid`, `m_axis_dci_tlast`, `irq`) | known in all 818 cycles after `rst_n` and `CTRL.DP_RESET` | known | `gls-reset` |

### Layout

Every unit is laid out from one flow configuration and one constraint file
(`syn/pnr/`). Seven units are laid out whole: `kpd_cfg`, `kpd_plan`,
`kpd_llrbuf`, `kpd_sched`, `kpd_gather`, `kpd_crc` and `kpd_rr` (41,427
cells after synthesis, just past the 40,000-cell limit, laid out whole
because its layout takes under three minutes). `kpd_scl` holds the two
decoders, about 960,000 cells, and is laid out at a reduced code length
(`KPD_NMAX=128` from 512) with both decoders, the list size of 8, the 32
LLR lanes and the 16-to-8 path sorter as built. The full-size decoder is
timed by `make synth` only.

### Not run

- The full-size `kpd_scl` was neither laid out nor proved equal to a
  netlist. Its global placement did not finish in 10 minutes on 4 cores,
  and a proof of its synthesized netlist gave no answer within an hour.
- `make gls` runs the main-path case only. Fourteen more cases passed by
  hand on an earlier netlist of release 1.0, and were not run again. Cases that reset the block mid-run or read registers
  that only the running model predicts are not run on the netlist.
- py3gpp 0.6.0 has no list decoder (its polar decoder is plain SC) and no
  puncturing or shortening in its rate matching, so the testbench and the
  BLER run carry their own implementations of those, written from TS 38.212,
  and use py3gpp for the CRC, the interleaver, the encoder where it applies,
  the reliability sequence and the Gold sequence. The BLER run adds
  Sionna's list-8 decoder as the nearest served floating-point reference.

Synthesis, layout, gate-level and equivalence results are in
`syn/README.rst`, and the remaining weaknesses are in
`doc/known_issues.rst`.

## Channel estimator (kpd_ceq)

`kpd_ceq` is the first companion block. It takes the frequency-domain REs of
the PDCCH CORESETs of up to four cells and four receive antennas, estimates
the channel from the PDCCH DMRS, combines the antennas by maximum-ratio
combining, scales by a tracked noise variance and sends six-bit QPSK LLRs on
the engine's LLR stream, so its output connects straight to `kpd_top`. It
has its own top level (`kpd_ceq_top`), file list (`rtl/kpd_ceq.f`),
registers and register header (`sw/kpd_ceq_regs.h`), and can be used
without the engine. This is release 1.0 of the block (its VERSION register
reads `0x01000000`). It has been through the engine's release checks:
synthesis, layout and equivalence of every unit, gate-level simulation, the
accuracy run against a floating-point receiver and a 500-seed regression.
`doc/known_issues.rst` lists what is left, among them a synthesis estimate
of the whole block with almost no margin.

```
 RE stream ─► kpd_ceq_in ──────► kpd_ceq_est ──► kpd_ceq_eq ──► kpd_ceq_pack ─► LLR stream (engine's format)
 (4 REs x 4 antennas)  │   (LS, smoothing,    (MRC, scale,    (16 LLRs a beat,
  whole PRBs, credits) │    interpolation)     saturation)     output FIFO)
                       └─► kpd_ceq_dmrs ─┘          │    ▲
                           (Gold jump)               └─► kpd_ceq_noise (tracker, scale)
 APB4 ─► kpd_ceq_cfg (registers, CORESET descriptors, COMMIT, counters) ─► irq
```

Documents: `doc/ceq_interface.rst` (ports, streams, registers, descriptors,
COMMIT and the outcome where requests meet), `doc/ceq_specification.rst`
(the arithmetic and the units, bit for bit), `doc/ceq_testplan.rst`,
`doc/ceq_formal.rst`, and the block's rows of `doc/design_review.rst`,
`doc/mutants.rst` and `doc/known_issues.rst`.

Features:

- RE input of one group (four subcarriers of one PRB) for four antennas a
  beat, cut into runs of one CORESET in one symbol. A PRB enters processing
  only when its three groups have arrived in order. Framing errors, key
  changes without run end, dropped runs and PRB copies of overlapping
  CORESETs are counted, and the output stays well formed for the engine.
- 48 CORESET descriptors (twelve per cell) and the cell settings in a shadow
  and an active bank. A COMMIT copy takes effect at the cell's next slot
  boundary in the stream.
- DMRS from the Gold sequence with a pipelined state jump, a new PRB every
  cycle, with the RB index counted from common RB 0 or from the CORESET's
  first RB (CORESET 0).
- LS estimate by add and subtract, box smoothing over 1, 3, 5 or 7 DMRS REs
  truncated at precoding-unit edges (REG bundles or contiguous RBs, cut at
  every missing PRB), linear interpolation to the payload REs, and noise
  samples from adjacent DMRS REs.
- Per-cell noise tracker with a shift factor and a floor, and the LLR scale
  from exact iterative divisions. A run's scale is fixed when its first beat
  is taken.
- MRC over one, two or four antennas, rounding and saturation to ±31 with a
  saturation count, and packing into the engine's 16-LLR beats with `tlast`
  passed on, behind an output FIFO in the RAM wrapper with credit-based flow
  control.

Measured results on the current RTL, release 1.0 with the CTRL.ENABLE fix in
`kpd_ceq_in` and the antenna select of `kpd_ceq_eq` moved into its first
stage (each figure names the make target that measured it). Rows marked 1.0
were measured on release 1.0 and not again.

| Figure | Result | Target | Target of `make` |
|---|---|---|---|
| One beat a cycle with any gap pattern: `tready` low without output backpressure | only for the noise-update wait, at most 56 cycles per symbol of a cell | at most 64 | `perf-ceq-throughput` |
| Run end to last LLR beat | at most 41 cycles | 64 | `perf-ceq-latency` |
| Four mu = 3 cells, 3-symbol CORESETs of 270 PRBs, four antennas, symbol by symbol: last input beat to last LLR of the symbol | at most 40 cycles, `tready` never low | 64 | `perf-ceq-load` |
| Chain into `kpd_top`: DCIs found by the engine, two cells with two and four antennas, multipath and noise | 38 of 38, none unexpected | every DCI | `test-ceq-chain` |
| Top-level scenarios (every setting, error row, COMMIT case and reset of the test plan, CTRL.ENABLE written while a first beat is held), each LLR compared with the model | 40 passed, 0 failed, under Verilator and the simulator | every scenario passes | `test-ceq-top`, `test-ceq-top-sim` |
| Constrained-random seeds 1 to 20 | 20 passed, 0 failed | every seed passes | `regress-ceq-ci` |
| Constrained-random seeds 1 to 500, with coverage | 1.0: 500 passed, 0 failed; 98.7 % of lines, 99.0 % of branches, 25 of 27 cover points (the other two by directed scenarios) | every seed passes | `regress-ceq-cov SEEDS=500` |
| Line and branch coverage of `rtl/ceq` | 98.7 % (304 of 308), 99.3 % (411 of 414), all 27 cover points | 90 % | `coverage-ceq` |
| Mutants of the block (30 rows) | 25 killed; the other 5 proved equivalent by induction (`doc/mutants.rst`), none waived | every row killed or proved equivalent | `mutants-ci`, `mutants-proofs` |
| Proofs of credits, output order and whole-PRB release (reduced model) | 6 properties unbounded, the rest bounded at depth 14 and 15; 5 of 6 planted faults caught | see `doc/ceq_formal.rst` | `formal-ceq` |
| Worst setup slack at 450 MHz, slow corner, after synthesis of `kpd_ceq_top` (netlist; estimate with wires and clock tree), clock not relaxed | +47.5 ps; +3 ps | no negative slack | `synth-ceq` |
| Units routed with no unrouted net, no DRC violation, no negative setup or hold slack at WC and BC, and both port delays on every port | 7 of 7 (worst: 178.1 ps setup at WC in `kpd_ceq_noise`, 19.1 ps hold at BC in `kpd_ceq_eq`); `kpd_ceq_in` and `kpd_ceq_est` at two antennas; `kpd_ceq_in` and `kpd_ceq_eq` laid out again, the other five from 1.0 | every unit | `pnr-ceq` |
| Routed unit netlists proved equal to their RTL | 7 of 7 (`kpd_ceq_in` and `kpd_ceq_eq` again, the other five from 1.0) | every unit | `equiv-ceq` |
| `backpressure_random` (four cells, 1/2/4 antennas, both granularities, every W) on the synthesized block, each LLR compared with the model | passes in two states and in four states from unknown values (10,146 cycles, 1,560 LLR beats) | passes | `gls-ceq`, `gls-ceq-sim` |
| Control outputs and register reset values after reset from unknown values (`s_apb_pready`, `s_apb_pslverr`, `s_apb_prdata`, `s_axis_re_tready`, `m_axis_llr_tvalid`, `m_axis_llr_tlast`, `irq`) | known in all 1,477 cycles watched, 80 reads correct | known | `gls-ceq-reset` |
| Gap at 1 % BLER of the fixed-point chain to the floating-point estimator and list-8 decoder (K = 76, E = 432; 1, 2 and 4 antennas; AWGN and three taps; both precoder granularities) | 1.0: at most 0.097 dB over the 12 configurations (`doc/ceq_accuracy.rst`) | 0.25 dB | `ceq-accuracy` |
| Loss of the fixed-point chain to a receiver with the true channel and noise variance, same set-up | 1.0: 1.3 to 3.4 dB (no target; the estimate is noise-limited at these Es/N0) | none | `ceq-accuracy` |
| LLR_SCALE reset value | 1.0: 0x0800, the value of least mean Es/N0 at 1 % BLER in the sweep (flat within 0.03 dB from 0x05A8 to 0x1000) | chosen by the run | `ceq-accuracy` |

`kpd_ceq_in` (41,603 cells whole) and `kpd_ceq_est` (77,368) are laid out
with two of the four antennas, and `kpd_ceq_eq` (54,981) whole, because its
combiner names antennas 2 and 3 and has no smaller size that keeps its
structure. `syn/README.rst` gives the layouts, the full-size runs of the two
reduced units and the equivalence results.

Not run on the release RTL of the block:

- The accuracy run (`make ceq-accuracy`, about 50 minutes) uses the
  bit-exact model, not the RTL, and was not repeated after the last RTL
  fixes, which made the RTL match the model. Its model check ran with the
  earlier LLR_SCALE reset value of 0x0400.
- The full-size layouts of `kpd_ceq_in` and `kpd_ceq_est` were made before
  the last change to `kpd_ceq_in`.
- `make gls-ceq` runs one case. All 36 directed scenarios passed on an
  earlier netlist of the block by hand, and were not run again.

## LDPC decoder (kpd_ldpc)

`kpd_ldpc` is the second companion block: a PDSCH LDPC decoder with HARQ
soft combining. Software pushes one job per transport block over APB, the
demapper sends the TB's LLRs as one packet tagged with the job, and the block
sends the TB's bytes and one status beat per job. It undoes the bit
interleaving and rate matching of every code block, adds the soft bits kept in
memory from earlier transmissions behind its AXI4 master, writes the combined
soft buffer back, and decodes with two layered normalized min-sum cores of 384
lanes. It has its own top level (`kpd_ldpc_top`), file list
(`rtl/kpd_ldpc.f`), registers and register header (`sw/kpd_ldpc_regs.h`), and
can be used without the engine. Its VERSION register reads `0x00010000`
(0.1): the block is built and checked, but has not been through its release
checks (see below and `doc/known_issues.rst`).

```
 APB4 ─► kpd_ldpc_cfg (registers, job FIFO, counters) ─► irq
              │ jobs
              ▼
         kpd_ldpc_job (parameters, one divider, pairing by tag, CB commands)
              │ commands in CB order
 LLR stream ─► kpd_ldpc_rx ──► CB buffers A, B ──► kpd_ldpc_core 0 ─┐
 (32 x 8 bit)  (streams,          ▲      │         kpd_ldpc_core 1 ─┤ hard decisions, CB order
               combining)         │      ▼                          ▼
               m_axi ◄──► kpd_ldpc_harq (stored words in,   kpd_ldpc_out ─► TB bytes, status
                                         combined words out)
```

Documents: `doc/ldpc_interface.rst` (ports, jobs and descriptor, packets and
pairing by tag, status, byte order, soft-buffer layout with the stored-length
formula and a worked example, registers, errors and the outcome where
requests meet), `doc/ldpc_specification.rst` (the derivation, rate recovery,
combining, decoder numerics, schedule, early termination, CRCs and the
interfaces between the units, bit for bit), `doc/ldpc_testplan.rst`,
`doc/ldpc_model_check.rst` (the protocol models), `doc/ldpc_accuracy.rst`,
and the block's rows of `doc/design_review.rst`, `doc/mutants.rst` and
`doc/known_issues.rst`.

Features:

- Jobs pushed over APB into an eight-entry FIFO, with MAX_ITER and the AXI
  attributes copied at the push, descriptor checks and the derivation of
  every TS 38.212 parameter (segmentation, lifting size, limited-buffer
  rate matching, the E split, k0, the combined length and the rows decoded)
  with one iterative divider, overlapped with the decoding of the job before.
- Packets paired with jobs by tag, so a lost TLAST, a lost packet or an
  orphan packet costs only the jobs involved, and a packet may come before
  its push.
- Rate recovery in the rate matcher's compressed order: Qm streams that
  collect whole words, merged updates of one word, per-bank queues, exact
  12-bit accumulation in two CB buffers of 16 banks, and the combining pass
  with the stored soft bits and saturation to 8 bits.
- AXI4 master with 16-beat bursts, eight reads outstanding against a
  128-beat read buffer, and a read-after-write rule counted per job, so a
  retransmission can be pushed right behind its own first transmission.
- Two layered normalized min-sum cores of 384 lanes, one circulant a cycle,
  any of the 51 lifting sizes of both base graphs, with rotated APP columns
  and one cyclic shifter, compressed check-to-variable storage, a generated
  schedule with separate read and write orders per row, a column scoreboard
  with forwarding, early termination and a one-CB hard-decision buffer.
- CB-order output with CRC24B per CB, the TB CRC (CRC24A or CRC16), the TB's
  bytes on `m_axis_tb` and one status beat per job after its data and its
  last write response.

Measured results (each figure names the make target that measured it):

| Figure | Result | Target | Target of `make` |
|---|---|---|---|
| Decoder, BG1, Zc = 384, K' = 8448, E = 16,896 (24 rows, 210 circulants an iteration), 8 iterations, ET off: first column load to the hard decisions | 1,962 cycles, 28 to 48 stall cycles an iteration, equal to the schedule generator's cycle model | 2,400 | `perf-ldpc-decoder` |
| Load slot, four TBs of TBS 53,288 (C = 7, Zc = 352), new data: first LLR to the last status | 29,345 cycles | 33,750 | `perf-ldpc-load-new` |
| The same slot as rv 2 retransmissions combining at full length (46 rows) | 44,914 cycles | 56,250 | `perf-ldpc-load-retx` |
| One-CB TB (BG1, Zc = 384, E = 16,896), last LLR to its status, rv 0 and rv 2 at full length | 2,579 and 3,913 cycles | 3,600 and 4,400 | `perf-ldpc-latency` |
| Input rate over a CB with 8,192 ≤ E ≤ Ncb' while a buffer is free, Qm 2, 4, 6 and 8; and with repetition | at least 0.996 beats a cycle; at least 0.926 with repetition | 0.95; 0.5 | `perf-ldpc-input` |
| Core against the bit-true model, every lifting size of both graphs and the corner cases, noisy inputs | 233 CBs, every hard decision and iteration count equal | every CB | `test-ldpc-core-model` |
| Top-level scenarios (base, error rows, design-review rows, corner cases), every byte, status, burst and memory word compared with the model | 40 passed under Verilator; the base, `tb_` and reset scenarios in the simulator | every scenario | `test-ldpc-top`, `test-ldpc-top-sim` |
| Constrained-random seeds 1 to 10; seeds 1 to 80 | all pass | every seed | `regress-ldpc-ci`, `regress-ldpc` |
| Mutants of the block (30 rows) | 26 killed, 2 proved equivalent, 2 waived with reasons (`doc/mutants.rst`) | every row killed or proved, at most 2 waived | `mutants-ci`, `mutants-proofs` |
| Protocol models of the HARQ order and the CB pipeline | no error in either; the wrong rules and planted faults each found | no error | `model` |
| Gap at 1 % BLER of the bit-true model to the floating-point decoder of the same schedule: BG1 rate 1/2, rate 0.9, BG2 rate 0.3, rv 0 + rv 2 of rate 0.9 | −0.046, 0.030, −0.058, −0.040 dB (`doc/ldpc_accuracy.rst`) | 0.25 dB | `ldpc-accuracy` |

Not run on the block: synthesis, layout, equivalence and gate-level
simulation, coverage and the proofs in `make check`, and a long random
regression. `doc/known_issues.rst` lists them with the block's weaknesses.
